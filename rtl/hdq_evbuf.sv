// Shared event buffer with one linked list per channel, kept in three one-port RAMs.
// We run in two-cycle frames: the even cycle enqueues (data write, link write at the old
// tail, free-FIFO pop read) and the odd cycle dequeues (data read, link read at the head,
// free-FIFO push write), so every RAM sees one access a cycle. The free FIFO is rebuilt
// after reset, a flush, or an uncorrectable link or free word, which also empties every list.
module hdq_evbuf
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES = BUFFER_ENTRIES,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter type enq_req_t = hdq_enq_req_t,
    parameter type deq_req_t = hdq_deq_req_t,
    parameter type deq_rsp_t = hdq_deq_rsp_t,
    localparam int unsigned AddrWidth = $clog2(ENTRIES),
    localparam int unsigned CountWidth = AddrWidth + 1
) (
    input logic clk,
    input logic rst_n,

    input  enq_req_t enq_req,
    output logic     enq_ready,
    input  deq_req_t deq_req,
    output logic     deq_ready,
    output deq_rsp_t deq_rsp,

    input  logic                                          flush,
    output logic                                          ready,
    output logic [        CountWidth-1:0]                 free_count,
    output logic [          CHANNELS-1:0][CountWidth-1:0] list_count,
    output logic                                          list_reset,
    output logic [SINGLE_ERROR_WIDTH-1:0]                 single_errors,
    output logic                                          double_error
);

  localparam int unsigned ChannelWidth = $clog2(CHANNELS);
  localparam int unsigned EventWidth = $bits(enq_req.event_data);
  localparam int unsigned DataCodeWidth = EventWidth + $clog2(
      EventWidth + $clog2(EventWidth) + 2
  ) + 1;
  localparam int unsigned AddrParityWidth = $clog2(AddrWidth + $clog2(AddrWidth) + 2);
  localparam int unsigned AddrCodeWidth = AddrWidth + AddrParityWidth + 1;
  localparam logic [AddrWidth-1:0] LastAddr = AddrWidth'(ENTRIES - 1);

  // Frame phase and rebuild
  logic                                    odd_cycle;
  logic                                    rebuilding;
  logic [   AddrWidth-1:0]                 rebuild_addr;
  logic                                    restart;

  // Free FIFO, with its head prefetched into next_addr
  logic [   AddrWidth-1:0]                 free_read_ptr;
  logic [   AddrWidth-1:0]                 free_write_ptr;
  logic [  CountWidth-1:0]                 free_stored;
  logic                                    prefetch;
  logic                                    prefetch_pending;
  logic                                    next_valid;
  logic [   AddrWidth-1:0]                 next_addr;

  // Lists
  logic [    CHANNELS-1:0][ AddrWidth-1:0] head;
  logic [    CHANNELS-1:0][ AddrWidth-1:0] tail;
  logic [    CHANNELS-1:0][CountWidth-1:0] count;
  logic [    CHANNELS-1:0][CountWidth-1:0] count_next;
  logic [    CHANNELS-1:0]                 count_nonzero;
  logic [    CHANNELS-1:0]                 count_several;

  // Slots
  logic [ChannelWidth-1:0]                 enq_channel;
  logic [ChannelWidth-1:0]                 deq_channel;
  logic                                    enq_fire;
  logic                                    deq_fire;
  logic                                    enq_linked;
  logic                                    deq_linked;

  // Dequeue read stage
  logic                                    read_valid;
  logic [ChannelWidth-1:0]                 read_channel;
  logic                                    read_linked;

  // RAM ports
  logic data_ce, data_we;
  logic [AddrWidth-1:0] data_addr;
  logic [DataCodeWidth-1:0] data_wdata, data_rdata;
  logic link_ce, link_we;
  logic [AddrWidth-1:0] link_addr;
  logic [AddrCodeWidth-1:0] link_wdata, link_rdata;
  logic free_ce, free_we;
  logic [AddrWidth-1:0] free_addr;
  logic [AddrCodeWidth-1:0] free_wdata, free_rdata;
  logic [AddrCodeWidth-1:0] rebuild_code;
  logic [CHANNELS-1:0][AddrCodeWidth-1:0] head_code;

  // Decoded read data
  logic [EventWidth-1:0] read_event;
  logic [AddrWidth-1:0] link_next;
  logic [AddrWidth-1:0] free_head;
  logic data_single, data_double;
  logic link_single, link_double;
  logic free_single, free_double;
  logic link_error;
  logic free_error;

  // The shipped event takes the 72-bit data word of the buffer's macros
  if (EventWidth == EVENT_WIDTH && DataCodeWidth != EVENT_WIDTH + ECC_WIDTH) begin : g_bad_code
    $error("hdq_evbuf: data code of %0d bits for a %0d-bit event", DataCodeWidth, EventWidth);
  end

  assign enq_channel = ChannelWidth'(enq_req.channel);
  assign deq_channel = ChannelWidth'(deq_req.channel);

  assign ready = !rebuilding;
  assign enq_ready = ready && !odd_cycle && next_valid && !flush;
  assign deq_ready = ready && odd_cycle && !flush;
  assign enq_fire = enq_req.valid && enq_ready;
  assign deq_fire = deq_req.valid && deq_ready;

  // The last entry of a list has no next pointer written, so its link word is never read
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_count_flags
    assign count_nonzero[channel] = count[channel] != '0;
    assign count_several[channel] = count[channel] > CountWidth'(1);
  end

  assign enq_linked = count_nonzero[enq_channel];
  assign deq_linked = count_several[deq_channel];

  assign prefetch = ready && !odd_cycle && free_stored != '0 && (!next_valid || enq_fire) && !flush;

  // Data RAM
  hdq_secded_enc #(
      .DATA_WIDTH(EventWidth)
  ) u_data_enc (
      .data(enq_req.event_data),
      .code(data_wdata)
  );

  assign data_ce   = enq_fire || deq_fire;
  assign data_we   = enq_fire;
  assign data_addr = enq_fire ? next_addr : head[deq_channel];

  hdq_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(DataCodeWidth)
  ) u_data_ram (
      .clk  (clk),
      .ce   (data_ce),
      .we   (data_we),
      .addr (data_addr),
      .wdata(data_wdata),
      .rdata(data_rdata)
  );

  hdq_secded_dec #(
      .DATA_WIDTH(EventWidth)
  ) u_data_dec (
      .code        (data_rdata),
      .data        (read_event),
      .single_error(data_single),
      .double_error(data_double)
  );

  // Link RAM
  hdq_secded_enc #(
      .DATA_WIDTH(AddrWidth)
  ) u_link_enc (
      .data(next_addr),
      .code(link_wdata)
  );

  assign link_ce   = (enq_fire && enq_linked) || (deq_fire && deq_linked);
  assign link_we   = enq_fire;
  assign link_addr = enq_fire ? tail[enq_channel] : head[deq_channel];

  hdq_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(AddrCodeWidth)
  ) u_link_ram (
      .clk  (clk),
      .ce   (link_ce),
      .we   (link_we),
      .addr (link_addr),
      .wdata(link_wdata),
      .rdata(link_rdata)
  );

  hdq_secded_dec #(
      .DATA_WIDTH(AddrWidth)
  ) u_link_dec (
      .code        (link_rdata),
      .data        (link_next),
      .single_error(link_single),
      .double_error(link_double)
  );

  // Free RAM: rebuild writes, dequeue pushes, enqueue slot prefetches
  //
  // The dequeue channel comes late from the scheduler's poll, so every head is encoded
  // beforehand and the channel only picks a code word.
  hdq_secded_enc #(
      .DATA_WIDTH(AddrWidth)
  ) u_free_enc (
      .data(rebuild_addr),
      .code(rebuild_code)
  );

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_head_code
    hdq_secded_enc #(
        .DATA_WIDTH(AddrWidth)
    ) u_head_enc (
        .data(head[channel]),
        .code(head_code[channel])
    );
  end

  assign free_wdata = rebuilding ? rebuild_code : head_code[deq_channel];

  assign free_ce = rebuilding || deq_fire || prefetch;
  assign free_we = rebuilding || deq_fire;
  always_comb begin
    if (rebuilding) begin
      free_addr = rebuild_addr;
    end else if (deq_fire) begin
      free_addr = free_write_ptr;
    end else begin
      free_addr = free_read_ptr;
    end
  end

  hdq_ram_sp #(
      .DEPTH(ENTRIES),
      .WIDTH(AddrCodeWidth)
  ) u_free_ram (
      .clk  (clk),
      .ce   (free_ce),
      .we   (free_we),
      .addr (free_addr),
      .wdata(free_wdata),
      .rdata(free_rdata)
  );

  hdq_secded_dec #(
      .DATA_WIDTH(AddrWidth)
  ) u_free_dec (
      .code        (free_rdata),
      .data        (free_head),
      .single_error(free_single),
      .double_error(free_double)
  );

  // Uncorrectable pointers
  assign link_error = read_valid && read_linked && link_double;
  assign free_error = prefetch_pending && free_double;
  assign restart = flush || link_error || free_error;

  // Frame phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      odd_cycle <= 1'b0;
    end else begin
      odd_cycle <= !odd_cycle;
    end
  end

  // Rebuild and free FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rebuilding       <= 1'b1;
      rebuild_addr     <= '0;
      free_read_ptr    <= '0;
      free_write_ptr   <= '0;
      free_stored      <= '0;
      prefetch_pending <= 1'b0;
      next_valid       <= 1'b0;
      next_addr        <= '0;
    end else if (restart) begin
      rebuilding       <= 1'b1;
      rebuild_addr     <= '0;
      free_read_ptr    <= '0;
      free_write_ptr   <= '0;
      free_stored      <= '0;
      prefetch_pending <= 1'b0;
      next_valid       <= 1'b0;
    end else if (rebuilding) begin
      rebuild_addr <= rebuild_addr + AddrWidth'(1);
      if (rebuild_addr == LastAddr) begin
        rebuilding  <= 1'b0;
        free_stored <= CountWidth'(ENTRIES);
      end
    end else begin
      prefetch_pending <= prefetch;
      if (prefetch) begin
        free_read_ptr <= free_read_ptr + AddrWidth'(1);
      end
      if (deq_fire) begin
        free_write_ptr <= free_write_ptr + AddrWidth'(1);
      end
      free_stored <= free_stored + CountWidth'(deq_fire) - CountWidth'(prefetch);
      if (prefetch_pending) begin
        next_valid <= 1'b1;
        next_addr  <= free_head;
      end else if (enq_fire) begin
        next_valid <= 1'b0;
      end
    end
  end

  assign free_count = free_stored + CountWidth'(next_valid) + CountWidth'(prefetch_pending);

  // Lists
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else if (!restart) begin
      if (read_valid && read_linked) begin
        head[read_channel] <= link_next;
      end
      if (enq_fire) begin
        tail[enq_channel] <= next_addr;
        if (!enq_linked) begin
          head[enq_channel] <= next_addr;
        end
      end
    end
  end

  // List counts
  //
  // Each count works out its step from its own register, and the late request channels
  // only pick it through masks, so that no carry chain waits on the scheduler. A dequeue
  // of the channel wins over an enqueue in the same cycle.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_count
    logic [CountWidth-1:0] count_up;
    logic [CountWidth-1:0] count_down;
    logic                  step_down;
    logic                  step_up;
    logic                  stay;

    assign count_up = count[channel] + CountWidth'(1);
    assign count_down = count[channel] - CountWidth'(1);
    assign step_down = deq_fire && deq_channel == ChannelWidth'(channel);
    assign step_up = enq_fire && enq_channel == ChannelWidth'(channel) && !step_down;
    assign stay = !step_down && !step_up;
    assign count_next[channel] = ({CountWidth{step_up}} & count_up) |
        ({CountWidth{step_down}} & count_down) | ({CountWidth{stay}} & count[channel]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (restart) begin
      count <= '0;
    end else begin
      count <= count_next;
    end
  end

  assign list_count = count;

  // Dequeue read stage and response
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      read_channel <= '0;
      read_linked  <= 1'b0;
      deq_rsp      <= '0;
    end else begin
      read_valid <= deq_fire && !restart;
      if (deq_fire) begin
        read_channel <= deq_channel;
        read_linked  <= deq_linked;
      end
      deq_rsp.valid <= read_valid && !restart;
      if (read_valid) begin
        deq_rsp.channel       <= CHANNEL_WIDTH'(read_channel);
        deq_rsp.uncorrectable <= data_double;
        deq_rsp.event_data    <= read_event;
      end
    end
  end

  // Error reporting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_reset <= 1'b0;
      single_errors <= '0;
      double_error <= 1'b0;
    end else begin
      list_reset <= link_error || free_error;
      single_errors <= SINGLE_ERROR_WIDTH'(read_valid && data_single) +
          SINGLE_ERROR_WIDTH'(read_valid && read_linked && link_single) +
          SINGLE_ERROR_WIDTH'(prefetch_pending && free_single);
      double_error <= (read_valid && data_double) || link_error || free_error;
    end
  end

  // The ownership model runs in simulation and in the proofs, which read the design for synthesis
`ifndef SYNTHESIS
  `define HDQ_EVBUF_MODEL
`elsif FORMAL
  `define HDQ_EVBUF_MODEL
`endif

`ifdef HDQ_EVBUF_MODEL
  // Ownership model: every address is in the free RAM, prefetched, or in one list
  typedef enum logic [1:0] {
    OWNER_FREE,
    OWNER_NEXT,
    OWNER_LIST
  } owner_e;

  owner_e                                    owner_kind   [ENTRIES];
  logic   [ChannelWidth-1:0]                 owner_channel[ENTRIES];
  logic   [  CountWidth-1:0]                 shadow_free;
  logic   [  CountWidth-1:0]                 shadow_next;
  logic   [    CHANNELS-1:0][CountWidth-1:0] shadow_list;
  logic                                      model_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_valid <= 1'b0;
    end else if (restart) begin
      model_valid <= 1'b0;
    end else if (rebuilding) begin
      // Start the model on the last rebuild write, when every address is free
      if (rebuild_addr == LastAddr) begin
        model_valid <= 1'b1;
        shadow_free <= CountWidth'(ENTRIES);
        shadow_next <= '0;
        shadow_list <= '0;
        for (int unsigned addr = 0; addr < ENTRIES; addr++) begin
          owner_kind[addr] <= OWNER_FREE;
        end
      end
    end else begin
      if (prefetch_pending) begin
        owner_kind[free_head] <= OWNER_NEXT;
      end
      if (enq_fire) begin
        owner_kind[next_addr]    <= OWNER_LIST;
        owner_channel[next_addr] <= enq_channel;
      end
      if (deq_fire) begin
        owner_kind[head[deq_channel]] <= OWNER_FREE;
      end
      shadow_free <= shadow_free - CountWidth'(prefetch_pending) + CountWidth'(deq_fire);
      shadow_next <= shadow_next + CountWidth'(prefetch_pending) - CountWidth'(enq_fire);
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        shadow_list[channel] <= shadow_list[channel] +
            CountWidth'(enq_fire && enq_channel == ChannelWidth'(channel)) -
            CountWidth'(deq_fire && deq_channel == ChannelWidth'(channel));
      end
    end
  end

  logic prefetched_free;
  logic enqueued_next;
  logic dequeued_own;
  logic head_own;
  logic tail_own;
  logic counts_match;

  assign prefetched_free = !prefetch_pending || owner_kind[free_head] == OWNER_FREE;
  assign enqueued_next = !enq_fire || owner_kind[next_addr] == OWNER_NEXT;
  assign dequeued_own = !deq_fire || (owner_kind[head[deq_channel]] == OWNER_LIST &&
      owner_channel[head[deq_channel]] == deq_channel);

  always_comb begin
    head_own = 1'b1;
    tail_own = 1'b1;
    counts_match = shadow_free == free_stored + CountWidth'(prefetch_pending) &&
        shadow_next == CountWidth'(next_valid);
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      // The head moves one cycle after a dequeue, when the link word has been read
      if (count[channel] != '0 && !(read_valid && read_channel == ChannelWidth'(channel))) begin
        head_own &= owner_kind[head[channel]] == OWNER_LIST &&
            owner_channel[head[channel]] == ChannelWidth'(channel);
      end
      if (count[channel] != '0) begin
        tail_own &= owner_kind[tail[channel]] == OWNER_LIST &&
            owner_channel[tail[channel]] == ChannelWidth'(channel);
      end
      counts_match &= shadow_list[channel] == count[channel];
    end
  end

  logic [31:0] listed_total;
  always_comb begin
    listed_total = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      listed_total += 32'(count[channel]);
    end
  end

`ifdef FORMAL
  always_ff @(posedge clk) begin
    if (rst_n && model_valid && !restart) begin
      assert (prefetched_free);
      assert (enqueued_next);
      assert (dequeued_own);
      assert (head_own);
      assert (tail_own);
      assert (counts_match);
    end
    if (rst_n) begin
      assert (!(enq_fire && deq_fire));
      assert (!deq_fire || count[deq_channel] != '0);
      assert (!enq_fire || next_valid);
    end
  end
`else
  // The scheduler may offer another lane's event while we are in a dequeue cycle, so only
  // the valid is held until taken
  a_enq_req_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      enq_req.valid && !enq_ready |=> enq_req.valid || flush || list_reset)
  else $error("hdq_evbuf: enqueue request withdrawn before it was taken");
  a_deq_answered :
  assert property (@(posedge clk) disable iff (!rst_n)
      deq_fire && !restart ##1 !restart |=> deq_rsp.valid)
  else $error("hdq_evbuf: dequeue not answered two cycles later");
  a_rsp_requested :
  assert property (@(posedge clk) disable iff (!rst_n) deq_rsp.valid |-> $past(deq_fire, 2))
  else $error("hdq_evbuf: response without a dequeue two cycles earlier");
  a_deq_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) deq_fire |-> count[deq_channel] != '0)
  else $error("hdq_evbuf: dequeue of an empty list");
  a_one_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(enq_fire && deq_fire))
  else $error("hdq_evbuf: enqueue and dequeue in one cycle");
  a_enq_prefetched :
  assert property (@(posedge clk) disable iff (!rst_n) enq_fire |-> next_valid)
  else $error("hdq_evbuf: enqueue without a prefetched address");
  a_channel_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      (enq_req.valid |-> 32'(enq_req.channel) < CHANNELS) and
      (deq_req.valid |-> 32'(deq_req.channel) < CHANNELS))
  else $error("hdq_evbuf: channel out of range");
  a_prefetched_free :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid && !restart |-> prefetched_free)
  else $error("hdq_evbuf: free FIFO handed out an address that is in use");
  a_enqueued_next :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid && !restart |-> enqueued_next)
  else $error("hdq_evbuf: enqueue wrote an address that was not prefetched");
  a_dequeued_own :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid && !restart |-> dequeued_own)
  else $error("hdq_evbuf: dequeue freed an entry of another list");
  a_ends_own :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid |-> head_own && tail_own)
  else $error("hdq_evbuf: list head or tail not owned by its list");
  a_counts_match :
  assert property (@(posedge clk) disable iff (!rst_n) model_valid |-> counts_match)
  else $error("hdq_evbuf: list or free count differs from the ownership model");
  a_entries_conserved :
  assert property (@(posedge clk) disable iff (!rst_n)
      !rebuilding |-> 32'(free_count) + listed_total == ENTRIES)
  else $error("hdq_evbuf: %0d free and %0d listed entries", free_count, listed_total);
  a_rsp_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(deq_rsp.valid))
  else $error("hdq_evbuf: unknown response valid");
`endif
`endif
  `undef HDQ_EVBUF_MODEL

endmodule
