// Local time code and time packets.
// The 48-bit sample counter starts at the first locked sample period and counts
// periods at the lane input stage's output, so time_code always names the sample
// leaving that stage. PPS edges and UTC strobes are tagged with the index and phase
// of their port cycle, and carry, PPS and UTC packets wait in a 32-packet FIFO.
module hdq_timebase
  import hdq_pkg::*;
#(
    // Cycles from an ADC port cycle to the lane input stage's output of that cycle
    parameter int unsigned PORT_LATENCY = 2
) (
    input logic clk,
    input logic rst_n,

    input logic                  frame_locked,
    input logic [SLOT_WIDTH-1:0] frame_phase,

    input logic        pps_async,
    input logic        utc_valid,
    input logic [31:0] utc_word,

    input logic                  time_set,
    input logic [TIME_WIDTH-1:0] time_load,

    output hdq_time_t                  time_code,
    output logic      [TIME_WIDTH-1:0] time_now,
    output logic      [          31:0] pps_period,
    output hdq_word_t                  time_word,
    input  logic                       time_ready,
    output logic                       time_fifo_drop
);

  localparam int unsigned FifoAddrWidth = $clog2(TIME_FIFO_DEPTH);
  localparam int unsigned PpsSyncLatency = 1;
  localparam int unsigned PpsDelay = PORT_LATENCY - PpsSyncLatency;
  localparam int unsigned UtcDelay = PORT_LATENCY + 1;

  typedef struct packed {
    packet_type_e               type_code;
    logic                       load;
    logic [HALF_TIME_WIDTH-1:0] stime;
    logic [HALF_TIME_WIDTH-1:0] ptime;
    logic [FRACTION_WIDTH-1:0]  fraction;
    logic [31:0]                extra;
  } time_packet_t;

  // Sample counter
  logic                  started;
  logic [TIME_WIDTH-1:0] sample_count;
  logic                  period_end;
  logic                  load_pending;
  logic [TIME_WIDTH-1:0] load_value;
  logic                  carry_event;
  logic                  carry_load;

  assign period_end = frame_locked && frame_phase == SLOT_WIDTH'(NUM_SLOTS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      sample_count <= '0;
      load_pending <= 1'b0;
      load_value   <= '0;
      carry_event  <= 1'b0;
      carry_load   <= 1'b0;
    end else begin
      carry_event <= 1'b0;
      carry_load  <= 1'b0;

      if (time_set) begin
        load_pending <= 1'b1;
        load_value   <= time_load;
      end

      if (period_end) begin
        started <= 1'b1;
        if (load_pending && !time_set) begin
          sample_count <= load_value;
          load_pending <= 1'b0;
          carry_event  <= 1'b1;
          carry_load   <= 1'b1;
        end else if (started) begin
          sample_count <= sample_count + 1'b1;
          carry_event  <= &sample_count[HALF_TIME_WIDTH-1:0];
        end
      end
    end
  end

  assign time_code.locked       = started;
  assign time_code.phase        = frame_phase;
  assign time_code.sample_start = started && frame_phase == '0;
  assign time_code.sample_count = sample_count;
  assign time_now               = sample_count;

  // Port-cycle time of PPS and UTC
  logic pps_sync;
  logic pps_sync_last;
  logic pps_edge;

  hdq_sync u_pps_sync (
      .clk     (clk),
      .rst_n   (rst_n),
      .async_in(pps_async),
      .sync_out(pps_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_sync_last <= 1'b0;
    end else begin
      pps_sync_last <= pps_sync;
    end
  end

  assign pps_edge = pps_sync && !pps_sync_last;

  // The edge and the strobe are delayed until the lane input stage shows their port cycle
  logic [PpsDelay:0] pps_pipe;
  logic [UtcDelay:0] utc_pipe;
  logic [      31:0] utc_word_pipe[UtcDelay+1];

  assign pps_pipe[0]      = pps_edge;
  assign utc_pipe[0]      = utc_valid;
  assign utc_word_pipe[0] = utc_word;

  for (genvar stage = 0; stage < PpsDelay; stage++) begin : g_pps_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_pipe[stage+1] <= 1'b0;
      end else begin
        pps_pipe[stage+1] <= pps_pipe[stage];
      end
    end
  end

  for (genvar stage = 0; stage < UtcDelay; stage++) begin : g_utc_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        utc_pipe[stage+1]      <= 1'b0;
        utc_word_pipe[stage+1] <= '0;
      end else begin
        utc_pipe[stage+1] <= utc_pipe[stage];
        if (utc_pipe[stage]) begin
          utc_word_pipe[stage+1] <= utc_word_pipe[stage];
        end
      end
    end
  end

  // PPS period
  logic [31:0] pps_cycles;
  logic        pps_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_cycles <= '0;
      pps_seen   <= 1'b0;
      pps_period <= '0;
    end else begin
      if (pps_edge) begin
        pps_cycles <= 32'd1;
        pps_seen   <= 1'b1;
        pps_period <= pps_seen ? pps_cycles : 32'd0;
      end else if (pps_cycles != '1) begin
        pps_cycles <= pps_cycles + 1'b1;
      end
    end
  end

  logic [31:0] pps_period_pipe[PpsDelay+1];
  assign pps_period_pipe[0] = pps_seen ? pps_cycles : 32'd0;

  for (genvar stage = 0; stage < PpsDelay; stage++) begin : g_pps_period_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_period_pipe[stage+1] <= '0;
      end else if (pps_pipe[stage]) begin
        pps_period_pipe[stage+1] <= pps_period_pipe[stage];
      end
    end
  end

  // Packets waiting to enter the FIFO, one push a cycle, carry first
  time_packet_t carry_packet;
  time_packet_t pps_packet;
  time_packet_t utc_packet;
  logic         carry_waiting;
  logic         pps_waiting;
  logic         utc_waiting;
  logic         carry_serviced;
  logic         pps_serviced;
  logic         utc_serviced;
  logic         fifo_push;
  time_packet_t fifo_push_packet;
  logic         fifo_full;
  logic         pps_arrival;
  logic         utc_arrival;
  logic         drop;

  assign pps_arrival    = pps_pipe[PpsDelay];
  assign utc_arrival    = utc_pipe[UtcDelay];
  assign carry_serviced = carry_waiting;
  assign pps_serviced   = pps_waiting && !carry_waiting;
  assign utc_serviced   = utc_waiting && !carry_waiting && !pps_waiting;
  assign fifo_push      = (carry_serviced || pps_serviced || utc_serviced) && !fifo_full;

  always_comb begin
    fifo_push_packet = utc_packet;
    if (carry_serviced) begin
      fifo_push_packet = carry_packet;
    end else if (pps_serviced) begin
      fifo_push_packet = pps_packet;
    end
  end

  // A packet that meets a full FIFO, or finds its own register still taken, is dropped
  assign drop = ((carry_serviced || pps_serviced || utc_serviced) && fifo_full)
      || (carry_event && carry_waiting && !carry_serviced)
      || (pps_arrival && pps_waiting && !pps_serviced)
      || (utc_arrival && utc_waiting && !utc_serviced);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_waiting  <= 1'b0;
      pps_waiting    <= 1'b0;
      utc_waiting    <= 1'b0;
      carry_packet   <= '0;
      pps_packet     <= '0;
      utc_packet     <= '0;
      time_fifo_drop <= 1'b0;
    end else begin
      time_fifo_drop <= drop;

      if (carry_serviced) begin
        carry_waiting <= 1'b0;
      end
      if (pps_serviced) begin
        pps_waiting <= 1'b0;
      end
      if (utc_serviced) begin
        utc_waiting <= 1'b0;
      end

      if (carry_event && (!carry_waiting || carry_serviced)) begin
        carry_waiting          <= 1'b1;
        carry_packet           <= '0;
        carry_packet.type_code <= PACKET_CARRY;
        carry_packet.load      <= carry_load;
        carry_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
      end

      if (pps_arrival && (!pps_waiting || pps_serviced)) begin
        pps_waiting          <= 1'b1;
        pps_packet           <= '0;
        pps_packet.type_code <= PACKET_PPS;
        pps_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        pps_packet.ptime     <= sample_count[HALF_TIME_WIDTH-1:0];
        pps_packet.fraction  <= {frame_phase, 2'b00};
        pps_packet.extra     <= pps_period_pipe[PpsDelay];
      end

      if (utc_arrival && (!utc_waiting || utc_serviced)) begin
        utc_waiting          <= 1'b1;
        utc_packet           <= '0;
        utc_packet.type_code <= PACKET_UTC;
        utc_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        utc_packet.ptime     <= sample_count[HALF_TIME_WIDTH-1:0];
        utc_packet.fraction  <= {frame_phase, 2'b00};
        utc_packet.extra     <= utc_word_pipe[UtcDelay];
      end
    end
  end

  // Time packet FIFO
  time_packet_t                   fifo_mem       [TIME_FIFO_DEPTH];
  logic         [FifoAddrWidth:0] fifo_write_ptr;
  logic         [FifoAddrWidth:0] fifo_read_ptr;
  logic                           fifo_empty;
  logic                           fifo_pop;
  logic         [            1:0] word_index;
  time_packet_t                   head;
  logic                           head_last;

  assign fifo_full  = (fifo_write_ptr ^ fifo_read_ptr) == {1'b1, {FifoAddrWidth{1'b0}}};
  assign fifo_empty = fifo_write_ptr == fifo_read_ptr;
  assign head       = fifo_mem[fifo_read_ptr[FifoAddrWidth-1:0]];
  assign head_last  = head.type_code == PACKET_CARRY || word_index == 2'd2;
  assign fifo_pop   = !fifo_empty && time_ready && head_last;

  always_ff @(posedge clk) begin
    if (fifo_push && !fifo_full) begin
      fifo_mem[fifo_write_ptr[FifoAddrWidth-1:0]] <= fifo_push_packet;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr  <= '0;
      word_index     <= '0;
    end else begin
      if (fifo_push && !fifo_full) begin
        fifo_write_ptr <= fifo_write_ptr + 1'b1;
      end
      if (fifo_pop) begin
        fifo_read_ptr <= fifo_read_ptr + 1'b1;
        word_index    <= '0;
      end else if (!fifo_empty && time_ready) begin
        word_index <= word_index + 1'b1;
      end
    end
  end

  // Packet words
  always_comb begin
    time_word.valid = !fifo_empty;
    time_word.last  = head_last;
    time_word.data  = '0;
    unique case (word_index)
      2'd0: begin
        time_word.data[28:26] = head.type_code;
        time_word.data[25]    = head.load;
        time_word.data[23:0]  = head.stime;
      end
      2'd1: time_word.data = {4'd0, head.ptime, head.fraction};
      default: time_word.data = head.extra;
    endcase
  end

`ifndef SYNTHESIS
  a_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_full |-> !(fifo_push && fifo_pop))
  else $error("hdq_timebase: push and pop with the FIFO full");
  a_word_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) time_ready |-> time_word.valid)
  else $error("hdq_timebase: time_ready without a word");
  a_utc_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) utc_valid |=> !utc_valid ##1 !utc_valid)
  else $error("hdq_timebase: UTC strobes closer than three cycles");
  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) started && !$past(
      load_pending
  ) && $changed(
      sample_count
  ) |-> sample_count == $past(
      sample_count
  ) + 1'b1)
  else $error("hdq_timebase: sample counter skipped");
`endif

endmodule
