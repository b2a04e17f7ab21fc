// Proof harness of the event buffer: every channel enqueues numbered events and must get
// them back once each, in order, from its own list

// The proofs check each invariant on the state of the same cycle, so that one step of
// induction is enough. Simulation runs them as concurrent assertions.
`ifdef FORMAL
`define HDQ_INVARIANT(name, expression) \
  always_comb if (rst_n) name : assert (expression);
`else
`define HDQ_INVARIANT(name, expression) \
  name : assert property (@(posedge clk) disable iff (!rst_n) expression);
`endif

module hdq_evbuf_formal
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES  = 16,
    parameter int unsigned CHANNELS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enq_valid,
    input logic [CHANNEL_WIDTH-1:0] enq_channel,
    input logic                     deq_valid,
    input logic [CHANNEL_WIDTH-1:0] deq_channel,
    input logic                     flush
);

  localparam int unsigned AddrWidth = $clog2(ENTRIES);
  localparam int unsigned CountWidth = AddrWidth + 1;
  localparam int unsigned ChannelWidth = $clog2(CHANNELS);
  // Sequence numbers wrap only past the most events a channel can have outstanding (a full
  // buffer and two reads), and narrow tags keep the proof small
  localparam int unsigned SeqWidth = $clog2(ENTRIES + 3);
  localparam int unsigned TagWidth = ChannelWidth + SeqWidth;
  localparam int unsigned DataCodeWidth = TagWidth + $clog2(TagWidth + $clog2(TagWidth) + 2) + 1;
  localparam int unsigned AddrCodeWidth = AddrWidth + $clog2(AddrWidth + $clog2(AddrWidth) + 2) + 1;

  // Owner encoding of the buffer model
  localparam logic [1:0] OwnerFree = 2'd0;
  localparam logic [1:0] OwnerNext = 2'd1;
  localparam logic [1:0] OwnerList = 2'd2;

  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [AddrCodeWidth-1:0] addr_code_t;
  typedef logic [DataCodeWidth-1:0] data_code_t;

  // Events are the channel and a sequence number
  typedef struct packed {
    logic [ChannelWidth-1:0] channel;
    logic [SeqWidth-1:0]     seq;
  } tag_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    tag_t                     event_data;
  } enq_req_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    logic                     uncorrectable;
    tag_t                     event_data;
  } deq_rsp_t;

  enq_req_t                                              enq_req;
  hdq_deq_req_t                                          deq_req;
  deq_rsp_t                                              deq_rsp;
  logic                                                  enq_ready;
  logic                                                  deq_ready;
  logic                                                  ready;
  logic                                                  list_reset;
  logic         [SINGLE_ERROR_WIDTH-1:0]                 single_errors;
  logic                                                  double_error;
  logic         [        CountWidth-1:0]                 free_count;
  logic         [          CHANNELS-1:0][CountWidth-1:0] list_count;

  logic         [          CHANNELS-1:0][  SeqWidth-1:0] seq_in;
  logic         [          CHANNELS-1:0][  SeqWidth-1:0] seq_out;
  logic         [          CHANNELS-1:0][           1:0] in_flight;
  logic                                                  enq_fire;
  logic                                                  deq_fire;
  logic                                                  flushed;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Environment
  m_enq_channel :
  assume property (@(posedge clk) disable iff (!rst_n) 32'(enq_channel) < CHANNELS);
  m_deq_channel :
  assume property (@(posedge clk) disable iff (!rst_n) 32'(deq_channel) < CHANNELS);
  m_deq_nonempty :
  assume property (@(posedge clk) disable iff (!rst_n)
      !deq_valid || list_count[ChannelWidth'(deq_channel)] != '0);

  // Numbered events
  always_comb begin
    enq_req = '0;
    enq_req.valid = enq_valid;
    enq_req.channel = enq_channel;
    enq_req.event_data.channel = ChannelWidth'(enq_channel);
    enq_req.event_data.seq = seq_in[ChannelWidth'(enq_channel)];
    deq_req = '0;
    deq_req.valid = deq_valid;
    deq_req.channel = deq_channel;
  end

  assign enq_fire = enq_valid && enq_ready;
  assign deq_fire = deq_valid && deq_ready;

  hdq_evbuf #(
      .ENTRIES  (ENTRIES),
      .CHANNELS (CHANNELS),
      .enq_req_t(enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(deq_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .deq_req      (deq_req),
      .deq_ready    (deq_ready),
      .deq_rsp      (deq_rsp),
      .flush        (flush),
      .ready        (ready),
      .free_count   (free_count),
      .list_count   (list_count),
      .list_reset   (list_reset),
      .single_errors(single_errors),
      .double_error (double_error)
  );

  // Scoreboard
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_in    <= '0;
      seq_out   <= '0;
      in_flight <= '0;
      flushed   <= 1'b0;
    end else begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (flush) begin
          seq_out[channel]   <= seq_in[channel];
          in_flight[channel] <= '0;
        end else begin
          if (enq_fire && 32'(enq_channel) == channel) begin
            seq_in[channel] <= seq_in[channel] + SeqWidth'(1);
          end
          if (deq_rsp.valid && 32'(deq_rsp.channel) == channel) begin
            seq_out[channel] <= seq_out[channel] + SeqWidth'(1);
          end
          in_flight[channel] <= in_flight[channel] +
              2'(deq_fire && 32'(deq_channel) == channel) -
              2'(deq_rsp.valid && 32'(deq_rsp.channel) == channel);
        end
      end
      if (flush) begin
        flushed <= 1'b1;
      end
    end
  end

  // Buffer state, read through the hierarchy
  logic                          odd_cycle;
  logic                          rebuilding;
  addr_t                         rebuild_addr;
  logic                          model_valid;
  addr_t                         read_ptr;
  addr_t                         write_ptr;
  logic       [  CountWidth-1:0] free_stored;
  logic                          prefetch_pending;
  logic                          next_valid;
  addr_t                         next_addr;
  addr_t      [    CHANNELS-1:0] head;
  addr_t      [    CHANNELS-1:0] tail;
  logic                          read_valid;
  logic       [ChannelWidth-1:0] read_channel;
  logic                          read_linked;
  data_code_t                    data_rdata;
  addr_code_t                    link_rdata;
  addr_code_t                    free_rdata;
  logic       [             1:0] owner_kind       [ENTRIES];
  logic       [ChannelWidth-1:0] owner_channel    [ENTRIES];
  data_code_t                    data_word        [ENTRIES];
  addr_code_t                    link_word        [ENTRIES];
  addr_code_t                    free_word        [ENTRIES];

  assign odd_cycle        = u_dut.odd_cycle;
  assign rebuilding       = u_dut.rebuilding;
  assign rebuild_addr     = u_dut.rebuild_addr;
  assign model_valid      = u_dut.model_valid;
  assign read_ptr         = u_dut.free_read_ptr;
  assign write_ptr        = u_dut.free_write_ptr;
  assign free_stored      = u_dut.free_stored;
  assign prefetch_pending = u_dut.prefetch_pending;
  assign next_valid       = u_dut.next_valid;
  assign next_addr        = u_dut.next_addr;
  assign head             = u_dut.head;
  assign tail             = u_dut.tail;
  assign read_valid       = u_dut.read_valid;
  assign read_channel     = u_dut.read_channel;
  assign read_linked      = u_dut.read_linked;
  assign data_rdata       = u_dut.u_data_ram.rdata;
  assign link_rdata       = u_dut.u_link_ram.rdata;
  assign free_rdata       = u_dut.u_free_ram.rdata;

  for (genvar address = 0; address < ENTRIES; address++) begin : g_view
    assign owner_kind[address]    = u_dut.owner_kind[address];
    assign owner_channel[address] = u_dut.owner_channel[address];
    assign data_word[address]     = u_dut.u_data_ram.mem[address];
    assign link_word[address]     = u_dut.u_link_ram.mem[address];
    assign free_word[address]     = u_dut.u_free_ram.mem[address];
  end

  // Every listed entry holds its sequence number, which orders the list: the head holds the
  // next number to come out and the tail the last one in. Comparing raw numbers rather than
  // offsets from the head keeps subtractors out of most of the invariants.
  logic                              listed    [ENTRIES];
  logic [SeqWidth-1:0]               entry_seq [ENTRIES];
  logic [SeqWidth-1:0]               seq_offset[ENTRIES];
  logic [CHANNELS-1:0][SeqWidth-1:0] head_seq;

  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      head_seq[channel] = seq_out[channel] + SeqWidth'(in_flight[channel]);
    end
    for (int unsigned address = 0; address < ENTRIES; address++) begin
      listed[address] = owner_kind[address] == OwnerList;
      entry_seq[address] = data_word[address][SeqWidth-1:0];
      seq_offset[address] = entry_seq[address] - head_seq[owner_channel[address]];
    end
  end

  // Entry invariants
  logic [ENTRIES-1:0] kind_ok;
  logic [ENTRIES-1:0] entry_ok;
  logic [ENTRIES-1:0] link_ok;
  logic [ENTRIES-1:0] next_ok;
  logic [ENTRIES-1:0] seq_unique;

  for (genvar address = 0; address < ENTRIES; address++) begin : g_entry
    logic       [ChannelWidth-1:0] channel;
    data_code_t                    data_code;
    addr_t                         target;
    addr_code_t                    link_code;
    logic                          has_next;

    assign channel  = owner_channel[address];
    assign target   = link_word[address][AddrWidth-1:0];
    assign has_next = entry_seq[address] + SeqWidth'(1) != seq_in[channel];

    hdq_secded_enc #(
        .DATA_WIDTH(TagWidth)
    ) u_data_code (
        .data({channel, data_word[address][SeqWidth-1:0]}),
        .code(data_code)
    );

    hdq_secded_enc #(
        .DATA_WIDTH(AddrWidth)
    ) u_link_code (
        .data(target),
        .code(link_code)
    );

    assign kind_ok[address] = owner_kind[address] != 2'd3;
    assign entry_ok[address] = !listed[address] ||
        (data_word[address] == data_code && 32'(seq_offset[address]) < 32'(list_count[channel]));
    assign link_ok[address] = !listed[address] || !has_next ||
        (link_word[address] == link_code && listed[target] && owner_channel[target] == channel &&
         entry_seq[target] == entry_seq[address] + SeqWidth'(1));
    assign next_ok[address] = (owner_kind[address] == OwnerNext) ==
        (next_valid && next_addr == addr_t'(address));

    always_comb begin
      seq_unique[address] = 1'b1;
      for (int unsigned other = address + 1; other < ENTRIES; other++) begin
        if (listed[address] && listed[other] && owner_channel[other] == channel &&
            entry_seq[other] == entry_seq[address]) begin
          seq_unique[address] = 1'b0;
        end
      end
    end
  end

  // Free FIFO: the slots from the read pointer on hold distinct free addresses
  logic       [ENTRIES-1:0] in_window;
  addr_t                    free_value    [ENTRIES];
  addr_t                    pending_value;
  addr_code_t               pending_code;
  logic       [ENTRIES-1:0] slot_ok;
  logic       [ENTRIES-1:0] slot_unique;
  logic       [ENTRIES-1:0] rebuilt_ok;
  logic                     pending_ok;

  logic       [ENTRIES-1:0] written;

  assign pending_value = free_rdata[AddrWidth-1:0];

  always_comb begin
    for (int unsigned slot = 0; slot < ENTRIES; slot++) begin
      written[slot] = slot < 32'(rebuild_addr);
    end
  end

  hdq_secded_enc #(
      .DATA_WIDTH(AddrWidth)
  ) u_pending_code (
      .data(pending_value),
      .code(pending_code)
  );

  assign pending_ok = !prefetch_pending ||
      (free_rdata == pending_code && owner_kind[pending_value] == OwnerFree);

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_slot
    addr_t      offset;
    addr_code_t free_code;
    addr_code_t rebuild_code;

    assign offset = addr_t'(slot) - read_ptr;
    assign in_window[slot] = CountWidth'(offset) < free_stored;
    assign free_value[slot] = free_word[slot][AddrWidth-1:0];

    hdq_secded_enc #(
        .DATA_WIDTH(AddrWidth)
    ) u_free_code (
        .data(free_value[slot]),
        .code(free_code)
    );

    hdq_secded_enc #(
        .DATA_WIDTH(AddrWidth)
    ) u_rebuild_code (
        .data(addr_t'(slot)),
        .code(rebuild_code)
    );

    assign slot_ok[slot] = !in_window[slot] ||
        (free_word[slot] == free_code && owner_kind[free_value[slot]] == OwnerFree &&
         !(prefetch_pending && free_value[slot] == pending_value));
    assign rebuilt_ok[slot] = !rebuilding || !written[slot] || free_word[slot] == rebuild_code;

    always_comb begin
      slot_unique[slot] = 1'b1;
      for (int unsigned other = slot + 1; other < ENTRIES; other++) begin
        if (in_window[slot] && in_window[other] && free_value[other] == free_value[slot]) begin
          slot_unique[slot] = 1'b0;
        end
      end
    end
  end

  // Owners counted by kind
  logic [CountWidth:0] free_owned;
  logic [CHANNELS-1:0][CountWidth:0] list_owned;

  always_comb begin
    free_owned = '0;
    list_owned = '0;
    for (int unsigned address = 0; address < ENTRIES; address++) begin
      free_owned += (CountWidth + 1)'(owner_kind[address] == OwnerFree);
      if (listed[address]) begin
        list_owned[owner_channel[address]] += (CountWidth + 1)'(1);
      end
    end
  end

  // Lists: head, tail, in-flight count and the dequeue read stage
  logic       [CHANNELS-1:0] head_ok;
  logic       [CHANNELS-1:0] tail_ok;
  logic       [CHANNELS-1:0] flight_ok;
  logic       [CHANNELS-1:0] owned_ok;
  logic                      read_ok;
  data_code_t                read_data_code;
  addr_t                     read_target;
  addr_code_t                read_link_code;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_list
    logic  stale_head;
    addr_t head_addr;
    addr_t tail_addr;

    // The head moves in the cycle after a dequeue, once the link word is read
    assign stale_head = read_valid && read_channel == ChannelWidth'(channel);
    assign head_addr = head[channel];
    assign tail_addr = tail[channel];

    assign head_ok[channel] = list_count[channel] == '0 || stale_head ||
        (listed[head_addr] && owner_channel[head_addr] == ChannelWidth'(channel) &&
         entry_seq[head_addr] == head_seq[channel]);
    assign tail_ok[channel] = list_count[channel] == '0 ||
        (listed[tail_addr] && owner_channel[tail_addr] == ChannelWidth'(channel) &&
         entry_seq[tail_addr] + SeqWidth'(1) == seq_in[channel]);
    assign flight_ok[channel] = in_flight[channel] == 2'(stale_head) +
        2'(deq_rsp.valid && 32'(deq_rsp.channel) == channel);
    assign owned_ok[channel] = rebuilding || 32'(list_owned[channel]) == 32'(list_count[channel]);
  end

  assign read_target = link_rdata[AddrWidth-1:0];

  hdq_secded_enc #(
      .DATA_WIDTH(TagWidth)
  ) u_read_data_code (
      .data({read_channel, seq_out[read_channel]}),
      .code(read_data_code)
  );

  hdq_secded_enc #(
      .DATA_WIDTH(AddrWidth)
  ) u_read_link_code (
      .data(read_target),
      .code(read_link_code)
  );

  assign read_ok = !read_valid || (data_rdata == read_data_code &&
      read_linked == (list_count[read_channel] != '0) && (!read_linked ||
      (link_rdata == read_link_code && listed[read_target] &&
       owner_channel[read_target] == read_channel &&
       entry_seq[read_target] == head_seq[read_channel])));

  // Properties: every event comes back once, in order, on its own channel
  int unsigned total;

  always_comb begin
    total = 32'(free_count);
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      total += 32'(list_count[channel]);
    end
  end

  `HDQ_INVARIANT(a_no_errors, !list_reset && single_errors == '0 && !double_error)
  `HDQ_INVARIANT(a_one_slot, !(enq_ready && deq_ready))
  `HDQ_INVARIANT(a_rsp_clean, !deq_rsp.valid || !deq_rsp.uncorrectable)
  `HDQ_INVARIANT(a_rsp_channel,
                 !deq_rsp.valid || deq_rsp.event_data.channel == ChannelWidth'(deq_rsp.channel))
  `HDQ_INVARIANT(
      a_rsp_order,
      !deq_rsp.valid || deq_rsp.event_data.seq == seq_out[ChannelWidth'(deq_rsp.channel)])
  `HDQ_INVARIANT(a_total, !ready || total == ENTRIES)

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_channel_check
    `HDQ_INVARIANT(a_outstanding,
                   32'(list_count[channel]) + 32'(in_flight[channel]) ==
        32'(SeqWidth'(seq_in[channel] - seq_out[channel])))
    `HDQ_INVARIANT(a_head, head_ok[channel])
    `HDQ_INVARIANT(a_tail, tail_ok[channel])
    `HDQ_INVARIANT(a_in_flight, flight_ok[channel])
    `HDQ_INVARIANT(a_list_owned, owned_ok[channel])
  end

  // Frame phase and rebuild
  logic rebuild_ok;

  assign rebuild_ok = !rebuilding || (!model_valid && list_count == '0 && free_stored == '0 &&
      read_ptr == '0 && write_ptr == '0 && !next_valid);

  `HDQ_INVARIANT(a_pending_phase, !prefetch_pending || (odd_cycle && !next_valid && !rebuilding))
  `HDQ_INVARIANT(a_read_phase, !read_valid || (!odd_cycle && !rebuilding))
  `HDQ_INVARIANT(a_rsp_phase,
                 !deq_rsp.valid || (odd_cycle && !rebuilding && 32'(deq_rsp.channel) < CHANNELS))
  `HDQ_INVARIANT(a_rebuild_empty, rebuild_ok)
  `HDQ_INVARIANT(a_model_running, rebuilding || model_valid)
  `HDQ_INVARIANT(a_model_counts, rebuilding || u_dut.counts_match)

  // Free FIFO
  `HDQ_INVARIANT(a_free_pointers,
                 write_ptr == read_ptr + addr_t'(free_stored) && 32'(free_stored) <= ENTRIES)
  `HDQ_INVARIANT(a_free_owned,
                 rebuilding || 32'(free_owned) == 32'(free_stored) + 32'(prefetch_pending))
  `HDQ_INVARIANT(a_pending, pending_ok)
  `HDQ_INVARIANT(a_read_stage, read_ok)

  for (genvar slot = 0; slot < ENTRIES; slot++) begin : g_slot_check
    `HDQ_INVARIANT(a_slot, slot_ok[slot])
    `HDQ_INVARIANT(a_slot_unique, slot_unique[slot])
    `HDQ_INVARIANT(a_rebuilt, rebuilt_ok[slot])
  end

  // Entries
  for (genvar address = 0; address < ENTRIES; address++) begin : g_entry_check
    `HDQ_INVARIANT(a_kind, rebuilding || kind_ok[address])
    `HDQ_INVARIANT(a_entry, rebuilding || entry_ok[address])
    `HDQ_INVARIANT(a_link, rebuilding || link_ok[address])
    `HDQ_INVARIANT(a_next, rebuilding || next_ok[address])
    `HDQ_INVARIANT(a_seq_unique, rebuilding || seq_unique[address])
  end

  // Reachability
  c_third_event :
  cover property (@(posedge clk) disable iff (!rst_n)
      deq_rsp.valid && seq_out[ChannelWidth'(deq_rsp.channel)] == SeqWidth'(3));
  c_full :
  cover property (@(posedge clk) disable iff (!rst_n) ready && free_count == '0);
  c_after_flush :
  cover property (@(posedge clk) disable iff (!rst_n) deq_rsp.valid && flushed);

endmodule

`undef HDQ_INVARIANT
