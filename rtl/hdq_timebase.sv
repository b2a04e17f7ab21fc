// Local time code and time packets.
// The 48-bit sample counter starts at the first locked sample period and counts
// periods at the lane input stage's output, so time_code always names the sample
// leaving that stage. PPS edges and UTC strobes are tagged with the index and phase
// of their port cycle, and so is a burst trigger while BURST_EN is set. The carry, PPS,
// UTC and burst packets of one cycle enter a 32-packet FIFO together in that order, and
// those that find no place are counted.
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
    input logic                  frame_end,

    input logic                 pps_async,
    input logic                 utc_valid,
    input logic [UTC_WIDTH-1:0] utc_word,

    input hdq_burst_trigger_t burst_trigger,
    input logic               burst_enable,

    input logic                  time_set,
    input logic [TIME_WIDTH-1:0] time_load,

    output hdq_time_t                        time_code,
    output logic      [      TIME_WIDTH-1:0] time_now,
    output logic      [PPS_PERIOD_WIDTH-1:0] pps_period,
    output hdq_word_t                        time_word,
    input  logic                             time_ready,
    output logic      [ TIME_DROP_WIDTH-1:0] time_fifo_drops
);

  localparam int unsigned FifoAddrWidth = $clog2(TIME_FIFO_DEPTH);
  localparam int unsigned PpsSyncLatency = 1;
  localparam int unsigned PpsDelay = PORT_LATENCY - PpsSyncLatency;
  localparam int unsigned UtcDelay = PORT_LATENCY + 1;
  localparam int unsigned BurstDelay = UtcDelay;
  localparam int unsigned FractionPadWidth = FRACTION_WIDTH - SLOT_WIDTH;
  localparam logic [FractionPadWidth-1:0] FractionPad = '0;

  typedef struct packed {
    packet_type_e               type_code;
    logic                       load;
    logic [HALF_TIME_WIDTH-1:0] stime;
    logic [HALF_TIME_WIDTH-1:0] ptime;
    logic [FRACTION_WIDTH-1:0]  fraction;
    logic [STREAM_WIDTH-1:0]    extra;
  } time_packet_t;

  // Sample counter
  //
  // A TIME_SET arrives in the cycle after the edge that completes its write, and must load
  // the first sample period that starts at least two port cycles after that edge. Periods
  // reach us PORT_LATENCY cycles after the port, so the command is held that many cycles
  // before it arms the load. The value is taken from time_load only then, which relies on
  // the register file holding it until the next APB write completes.
  logic                    started;
  logic [  TIME_WIDTH-1:0] sample_count;
  logic                    period_end;
  logic [PORT_LATENCY-1:0] set_delay;
  logic                    load_pending;
  logic [  TIME_WIDTH-1:0] load_value;
  logic                    load_now;
  logic                    carry_event;
  logic                    carry_load;
  logic                    period_start;

  assign period_end = frame_locked && frame_end;
  assign load_now   = period_end && load_pending;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started      <= 1'b0;
      sample_count <= '0;
      set_delay    <= '0;
      load_pending <= 1'b0;
      load_value   <= '0;
      carry_event  <= 1'b0;
      carry_load   <= 1'b0;
      period_start <= 1'b0;
    end else begin
      carry_event  <= 1'b0;
      carry_load   <= 1'b0;
      period_start <= period_end;
      set_delay    <= {set_delay[PORT_LATENCY-2:0], time_set};

      if (load_now) begin
        load_pending <= 1'b0;
      end
      if (set_delay[PORT_LATENCY-1]) begin
        load_pending <= 1'b1;
        load_value   <= time_load;
      end

      if (period_end) begin
        started <= 1'b1;
        if (load_now) begin
          sample_count <= load_value;
          carry_event  <= 1'b1;
          carry_load   <= 1'b1;
        end else if (started) begin
          sample_count <= sample_count + 1'b1;
          carry_event  <= &sample_count[HALF_TIME_WIDTH-1:0];
        end
      end
    end
  end

  // Periods end on frame_end rather than on phase 3, because the last period of the old
  // grid at a relock can end early. That cut period has an index of its own, so the
  // millisecond grid and the spectrum lengths count it too.
  assign time_code.locked       = started;
  assign time_code.phase        = frame_phase;
  assign time_code.sample_start = period_start;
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

  // The edge, the strobe and the trigger are delayed until the lane input stage shows
  // their port cycle
  logic [PpsDelay:0] pps_pipe;

  assign pps_pipe[0] = pps_edge;

  for (genvar stage = 0; stage < PpsDelay; stage++) begin : g_pps_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_pipe[stage+1] <= 1'b0;
      end else begin
        pps_pipe[stage+1] <= pps_pipe[stage];
      end
    end
  end

  logic                               utc_arrival;
  logic               [UTC_WIDTH-1:0] utc_arrival_word;
  logic                               burst_request;
  logic                               burst_arrival;
  hdq_burst_trigger_t                 burst_fields;

  assign burst_request = burst_trigger.valid && burst_enable;

  hdq_delay #(
      .DEPTH (UtcDelay),
      .data_t(logic [UTC_WIDTH-1:0])
  ) u_utc_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (utc_valid),
      .in_data  (utc_word),
      .out_valid(utc_arrival),
      .out_data (utc_arrival_word)
  );

  hdq_delay #(
      .DEPTH (BurstDelay),
      .data_t(hdq_burst_trigger_t)
  ) u_burst_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (burst_request),
      .in_data  (burst_trigger),
      .out_valid(burst_arrival),
      .out_data (burst_fields)
  );

  // PPS period
  //
  // The period register is also the first stage of the delay that brings the
  // period to the PPS packet, so PORT_LATENCY must be at least 2.
  logic [PPS_PERIOD_WIDTH-1:0] pps_cycles;
  logic                        pps_seen;

  if (PpsDelay < 1) begin : g_latency_check
    $error("hdq_timebase: PORT_LATENCY must be at least 2");
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pps_cycles <= '0;
      pps_seen   <= 1'b0;
      pps_period <= '0;
    end else begin
      if (pps_edge) begin
        pps_cycles <= PPS_PERIOD_WIDTH'(1);
        pps_seen   <= 1'b1;
        pps_period <= pps_seen ? pps_cycles : '0;
      end else if (pps_cycles != '1) begin
        pps_cycles <= pps_cycles + 1'b1;
      end
    end
  end

  logic [PPS_PERIOD_WIDTH-1:0] pps_period_pipe[PpsDelay];
  assign pps_period_pipe[0] = pps_period;

  for (genvar stage = 1; stage < PpsDelay; stage++) begin : g_pps_period_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pps_period_pipe[stage] <= '0;
      end else if (pps_pipe[stage]) begin
        pps_period_pipe[stage] <= pps_period_pipe[stage-1];
      end
    end
  end

  // Packets of one cycle
  logic         pps_arrival;
  logic         carry_staged;
  logic         pps_staged;
  logic         utc_staged;
  logic         burst_staged;
  time_packet_t carry_packet;
  time_packet_t pps_packet;
  time_packet_t utc_packet;
  time_packet_t burst_packet;

  assign pps_arrival = pps_pipe[PpsDelay];

  logic unused_burst_valid;
  assign unused_burst_valid = burst_fields.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carry_staged <= 1'b0;
      pps_staged   <= 1'b0;
      utc_staged   <= 1'b0;
      burst_staged <= 1'b0;
      carry_packet <= '0;
      pps_packet   <= '0;
      utc_packet   <= '0;
      burst_packet <= '0;
    end else begin
      carry_staged <= carry_event;
      pps_staged   <= pps_arrival;
      utc_staged   <= utc_arrival;
      burst_staged <= burst_arrival;

      if (carry_event) begin
        carry_packet           <= '0;
        carry_packet.type_code <= PACKET_CARRY;
        carry_packet.load      <= carry_load;
        carry_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
      end

      if (pps_arrival) begin
        pps_packet           <= '0;
        pps_packet.type_code <= PACKET_PPS;
        pps_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        pps_packet.ptime     <= sample_count[HALF_TIME_WIDTH-1:0];
        pps_packet.fraction  <= {frame_phase, FractionPad};
        pps_packet.extra     <= pps_period_pipe[PpsDelay-1];
      end

      if (utc_arrival) begin
        utc_packet           <= '0;
        utc_packet.type_code <= PACKET_UTC;
        utc_packet.stime     <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        utc_packet.ptime     <= sample_count[HALF_TIME_WIDTH-1:0];
        utc_packet.fraction  <= {frame_phase, FractionPad};
        utc_packet.extra     <= utc_arrival_word;
      end

      if (burst_arrival) begin
        burst_packet <= '0;
        burst_packet.type_code <= PACKET_BURST;
        burst_packet.stime <= sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        burst_packet.ptime <= sample_count[HALF_TIME_WIDTH-1:0];
        burst_packet.fraction <= {frame_phase, FractionPad};
        burst_packet.extra <= hdq_burst_word_t'{
            instances: burst_fields.instances,
            range_index: burst_fields.range_index,
            level: burst_fields.level,
            number: burst_fields.number,
            default: '0
        };
      end
    end
  end

  // Places in the FIFO
  //
  // Every packet of a cycle is written in the next cycle, carry first, then PPS,
  // UTC and burst, so none waits behind another. Packets beyond the free places are
  // dropped, and each one is counted.
  typedef logic [FifoAddrWidth:0] fifo_count_t;

  fifo_count_t                       fifo_write_ptr;
  fifo_count_t                       fifo_read_ptr;
  fifo_count_t                       fifo_fill;
  fifo_count_t                       fifo_room;
  fifo_count_t                       pps_offset;
  fifo_count_t                       utc_offset;
  fifo_count_t                       burst_offset;
  logic                              carry_accepted;
  logic                              pps_accepted;
  logic                              utc_accepted;
  logic                              burst_accepted;
  fifo_count_t                       push_count;
  logic        [TIME_DROP_WIDTH-1:0] staged_count;
  logic        [TIME_DROP_WIDTH-1:0] drop_count;

  assign fifo_fill = fifo_write_ptr - fifo_read_ptr;
  assign fifo_room = fifo_count_t'(TIME_FIFO_DEPTH) - fifo_fill;
  assign pps_offset = fifo_count_t'(carry_staged);
  assign utc_offset = fifo_count_t'(carry_staged) + fifo_count_t'(pps_staged);
  assign burst_offset = utc_offset + fifo_count_t'(utc_staged);

  assign carry_accepted = carry_staged && fifo_room != '0;
  assign pps_accepted = pps_staged && fifo_room > pps_offset;
  assign utc_accepted = utc_staged && fifo_room > utc_offset;
  assign burst_accepted = burst_staged && fifo_room > burst_offset;

  assign push_count = fifo_count_t'(carry_accepted) + fifo_count_t'(pps_accepted)
      + fifo_count_t'(utc_accepted) + fifo_count_t'(burst_accepted);
  assign staged_count = TIME_DROP_WIDTH'(carry_staged) + TIME_DROP_WIDTH'(pps_staged)
      + TIME_DROP_WIDTH'(utc_staged) + TIME_DROP_WIDTH'(burst_staged);
  assign drop_count = staged_count - TIME_DROP_WIDTH'(push_count);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_fifo_drops <= '0;
    end else begin
      time_fifo_drops <= drop_count;
    end
  end

  // Time packet FIFO
  localparam int unsigned WordIndexWidth = $clog2(TIME_PACKET_WORDS);
  localparam logic [WordIndexWidth-1:0] HeaderWord = '0;
  localparam logic [WordIndexWidth-1:0] PtimeWord = WordIndexWidth'(1);
  localparam logic [WordIndexWidth-1:0] LastWord = WordIndexWidth'(TIME_PACKET_WORDS - 1);

  time_packet_t                      fifo_mem   [TIME_FIFO_DEPTH];
  logic         [ FifoAddrWidth-1:0] carry_slot;
  logic         [ FifoAddrWidth-1:0] pps_slot;
  logic         [ FifoAddrWidth-1:0] utc_slot;
  logic         [ FifoAddrWidth-1:0] burst_slot;
  logic                              fifo_empty;
  logic                              fifo_pop;
  logic         [WordIndexWidth-1:0] word_index;
  time_packet_t                      head;
  logic                              head_last;

  assign carry_slot = fifo_write_ptr[FifoAddrWidth-1:0];
  assign pps_slot   = carry_slot + pps_offset[FifoAddrWidth-1:0];
  assign utc_slot   = carry_slot + utc_offset[FifoAddrWidth-1:0];
  assign burst_slot = carry_slot + burst_offset[FifoAddrWidth-1:0];
  assign fifo_empty = fifo_write_ptr == fifo_read_ptr;
  assign head       = fifo_mem[fifo_read_ptr[FifoAddrWidth-1:0]];
  assign head_last  = head.type_code == PACKET_CARRY || word_index == LastWord;
  assign fifo_pop   = !fifo_empty && time_ready && head_last;

  always_ff @(posedge clk) begin
    if (carry_accepted) begin
      fifo_mem[carry_slot] <= carry_packet;
    end
    if (pps_accepted) begin
      fifo_mem[pps_slot] <= pps_packet;
    end
    if (utc_accepted) begin
      fifo_mem[utc_slot] <= utc_packet;
    end
    if (burst_accepted) begin
      fifo_mem[burst_slot] <= burst_packet;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_write_ptr <= '0;
      fifo_read_ptr  <= '0;
      word_index     <= '0;
    end else begin
      fifo_write_ptr <= fifo_write_ptr + push_count;
      if (fifo_pop) begin
        fifo_read_ptr <= fifo_read_ptr + 1'b1;
        word_index    <= '0;
      end else if (!fifo_empty && time_ready) begin
        word_index <= word_index + 1'b1;
      end
    end
  end

  // Packet words
  hdq_time_header_t head_header;
  hdq_time_ptime_t  head_ptime;

  always_comb begin
    head_header             = '0;
    head_header.packet_type = head.type_code;
    head_header.load        = head.load;
    head_header.stime       = head.stime;
    head_ptime              = '0;
    head_ptime.ptime        = head.ptime;
    head_ptime.fraction     = head.fraction;
  end

  always_comb begin
    time_word.valid = !fifo_empty;
    time_word.last  = head_last;
    unique case (word_index)
      HeaderWord: time_word.data = head_header;
      PtimeWord: time_word.data = head_ptime;
      default: time_word.data = head.extra;
    endcase
  end

`ifndef SYNTHESIS
  a_fifo_fill_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_fill <= fifo_count_t'(TIME_FIFO_DEPTH))
  else $error("hdq_timebase: FIFO holds %0d packets", fifo_fill);
  a_drop_only_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count != '0 |-> push_count == fifo_room)
  else $error("hdq_timebase: time packet dropped with a place free");
  a_word_ready_only_when_valid :
  assert property (@(posedge clk) disable iff (!rst_n) time_ready |-> time_word.valid)
  else $error("hdq_timebase: time_ready without a word");
  a_count_monotonic :
  assert property (@(posedge clk) disable iff (!rst_n) started && !$past(
      load_now
  ) && $changed(
      sample_count
  ) |-> sample_count == $past(
      sample_count
  ) + 1'b1)
  else $error("hdq_timebase: sample counter skipped");
  a_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n) time_word.valid && !time_ready |=> $stable(
      time_word
  ))
  else $error("hdq_timebase: time word changed before it was taken");
  a_burst_staged :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_trigger.valid && burst_enable |-> ##(BurstDelay + 1) burst_staged)
  else $error("hdq_timebase: burst trigger with BURST_EN set was not staged");
  a_burst_queued_or_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_staged |-> burst_accepted || push_count == fifo_room && drop_count != '0)
  else $error("hdq_timebase: burst packet neither queued nor counted");
  a_burst_packet_written :
  assert property (@(posedge clk) disable iff (!rst_n) burst_accepted |=> fifo_mem[$past(
      burst_slot
  )] == $past(
      burst_packet
  ))
  else $error("hdq_timebase: burst packet not in its FIFO place");
  a_burst_after_others :
  assert property (@(posedge clk) disable iff (!rst_n) burst_accepted |->
      (carry_accepted || !carry_staged) && (pps_accepted || !pps_staged) &&
      (utc_accepted || !utc_staged))
  else $error("hdq_timebase: burst packet queued ahead of an earlier time packet");
  a_start_after_count :
  assert property (@(posedge clk) disable iff (!rst_n) time_code.sample_start |-> started && (
      !$past(started) || $past(load_now) || sample_count == $past(sample_count) + 1'b1))
  else $error("hdq_timebase: sample period started without a count");
  a_start_at_phase_zero :
  assert property (@(posedge clk) disable iff (!rst_n) time_code.sample_start |-> frame_phase == '0)
  else $error("hdq_timebase: sample period started at phase %0d", frame_phase);
  a_load_value_stable :
  assert property (@(posedge clk) disable iff (!rst_n) set_delay != '0 |-> $stable(time_load))
  else $error("hdq_timebase: TIME_LOAD changed while a TIME_SET was armed");
`endif

endmodule
