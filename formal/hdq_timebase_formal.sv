// Proof harness of the time base: exact carry, counter steps, carry order and time packet loss,
// with sample periods of any length from one to four cycles
module hdq_timebase_formal
  import hdq_pkg::*;
#(
    // Zero leaves out the watched carry
    parameter bit CHECK_ORDER = 1'b1,
    // Least cycles from one UTC strobe to the next, 1 for none
    parameter int unsigned UTC_SPACING = 1,
    // No reads, so that a bounded run reaches a full FIFO sooner
    parameter bit FILL_ONLY = 1'b0,
    // Zero leaves out the exact drop rule, so that the loss count is checked alone
    parameter bit CHECK_FULL_DROP = 1'b1
) (
    input logic                                clk,
    input logic                                rst_n,
    input logic               [SLOT_WIDTH-1:0] phase_start,
    // Ends the period early, as the last period of the old grid at a relock
    input logic                                cut,
    input logic                                frame_locked,
    input logic                                pps_async,
    input logic                                utc_valid,
    input logic               [          31:0] utc_word,
    input hdq_burst_trigger_t                  burst_trigger,
    input logic                                burst_enable,
    input logic                                time_set,
    input logic               [TIME_WIDTH-1:0] time_load,
    input logic                                time_ready,
    input logic                                watch
);

  localparam int unsigned TallyWidth = 8;
  localparam int unsigned PpsMinHigh = 3;

  typedef logic [TallyWidth-1:0] tally_t;

  logic      [     SLOT_WIDTH-1:0] frame_phase;
  logic                            frame_end;
  hdq_time_t                       time_code;
  logic      [     TIME_WIDTH-1:0] time_now;
  logic      [               31:0] pps_period;
  hdq_word_t                       time_word;
  logic      [TIME_DROP_WIDTH-1:0] time_fifo_drops;

  hdq_timebase u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_locked   (frame_locked),
      .frame_phase    (frame_phase),
      .frame_end      (frame_end),
      .pps_async      (pps_async),
      .utc_valid      (utc_valid),
      .utc_word       (utc_word),
      .burst_trigger  (burst_trigger),
      .burst_enable   (burst_enable),
      .time_set       (time_set),
      .time_load      (time_load),
      .time_code      (time_code),
      .time_now       (time_now),
      .pps_period     (pps_period),
      .time_word      (time_word),
      .time_ready     (time_ready),
      .time_fifo_drops(time_fifo_drops)
  );

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Phase from any start, with periods of one to four cycles
  assign frame_end = frame_phase == SLOT_WIDTH'(NUM_SLOTS - 1) || cut;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase <= phase_start;
    end else begin
      frame_phase <= frame_end ? '0 : frame_phase + 1'b1;
    end
  end

  // Environment
  logic locked_before;
  logic pps_before;
  logic [1:0] pps_high_run;
  logic [2:0] utc_gap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_before <= 1'b0;
      pps_before    <= 1'b0;
      pps_high_run  <= '0;
      utc_gap       <= '1;
    end else begin
      if (utc_valid) begin
        utc_gap <= 3'd1;
      end else if (utc_gap != '1) begin
        utc_gap <= utc_gap + 1'b1;
      end
      locked_before <= frame_locked;
      pps_before    <= pps_async;
      if (!pps_async) begin
        pps_high_run <= '0;
      end else if (pps_high_run != 2'(PpsMinHigh)) begin
        pps_high_run <= pps_high_run + 1'b1;
      end
    end
  end

  m_lock_holds :
  assume property (@(posedge clk) disable iff (!rst_n) !locked_before || frame_locked);
  m_pps_high :
  assume property (@(posedge clk) disable iff (!rst_n)
      !pps_before || 32'(pps_high_run) >= PpsMinHigh || pps_async);
  m_utc_spacing :
  assume property (@(posedge clk) disable iff (!rst_n) !utc_valid || 32'(utc_gap) >= UTC_SPACING);
  m_fill_only :
  assume property (@(posedge clk) disable iff (!rst_n) !FILL_ONLY || !time_ready);
  m_ready_with_word :
  assume property (@(posedge clk) disable iff (!rst_n) !time_ready || time_word.valid);

  // Reference counter, from the sample time rules: 0 until the first locked period,
  // then one step a period. A TIME_SET seen in cycle t loads at the first period end
  // from cycle t + 3 on, which makes the first sample period that starts two port cycles
  // after its write.
  logic                  period_end;
  logic                  ref_started;
  logic [           1:0] ref_arming;
  logic                  ref_load_pending;
  logic [TIME_WIDTH-1:0] ref_load;
  logic [TIME_WIDTH-1:0] ref_count;
  logic                  ref_carry;
  logic                  ref_carry_load;

  assign period_end = frame_locked && frame_end;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_started      <= 1'b0;
      ref_arming       <= '0;
      ref_load_pending <= 1'b0;
      ref_load         <= '0;
      ref_count        <= '0;
      ref_carry        <= 1'b0;
      ref_carry_load   <= 1'b0;
    end else begin
      ref_carry      <= 1'b0;
      ref_carry_load <= 1'b0;
      ref_arming     <= {ref_arming[0], time_set};
      if (period_end && ref_load_pending) begin
        ref_load_pending <= 1'b0;
      end
      if (ref_arming[1]) begin
        ref_load_pending <= 1'b1;
        ref_load         <= time_load;
      end
      if (period_end) begin
        ref_started <= 1'b1;
        if (ref_load_pending) begin
          ref_count      <= ref_load;
          ref_carry      <= 1'b1;
          ref_carry_load <= 1'b1;
        end else if (ref_started) begin
          ref_count <= ref_count + 1'b1;
          ref_carry <= ref_count[HALF_TIME_WIDTH-1:0] == '1;
        end
      end
    end
  end

  // The register file holds TIME_LOAD for at least two cycles after a TIME_SET
  logic [TIME_WIDTH-1:0] time_load_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_load_last <= '0;
    end else begin
      time_load_last <= time_load;
    end
  end

  m_load_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      ref_arming == '0 || time_load == time_load_last);

  // Queue entry and occupancy, read inside the time base
  logic carry_arrival;
  logic pps_arrival;
  logic utc_arrival;
  logic burst_arrival;
  logic [$clog2(TIME_FIFO_DEPTH):0] fill;
  tally_t occupancy;
  tally_t room;
  tally_t waiting;
  tally_t drop_now;
  tally_t excess;

  assign carry_arrival = u_dut.carry_event;
  assign pps_arrival = u_dut.pps_arrival;
  assign utc_arrival = u_dut.utc_arrival;
  assign burst_arrival = u_dut.burst_arrival;
  // The pointers carry one wrap bit, so their difference is taken at their own width
  assign fill = u_dut.fifo_write_ptr - u_dut.fifo_read_ptr;
  assign occupancy = TallyWidth'(fill);
  assign room = TallyWidth'(TIME_FIFO_DEPTH) - occupancy;
  assign waiting = TallyWidth'(u_dut.carry_staged) + TallyWidth'(u_dut.pps_staged)
      + TallyWidth'(u_dut.utc_staged) + TallyWidth'(u_dut.burst_staged);
  assign drop_now = TallyWidth'(u_dut.drop_count);
  assign excess = waiting > room ? waiting - room : '0;

  // Packet tallies at the port
  logic   departure;
  tally_t arrived;
  tally_t departed;
  tally_t dropped;

  assign departure = time_word.valid && time_ready && time_word.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrived  <= '0;
      departed <= '0;
      dropped  <= '0;
    end else begin
      arrived <= arrived + TallyWidth'(carry_arrival) + TallyWidth'(pps_arrival)
          + TallyWidth'(utc_arrival) + TallyWidth'(burst_arrival);
      departed <= departed + TallyWidth'(departure);
      dropped <= dropped + TallyWidth'(time_fifo_drops);
    end
  end

  // Counter and carry
  a_count :
  assert property (@(posedge clk) disable iff (!rst_n) time_now == ref_count);
  a_carry_exact :
  assert property (@(posedge clk) disable iff (!rst_n) carry_arrival == ref_carry);

  // Every packet that enters leaves on the stream, waits, or is counted as dropped
  a_no_silent_loss :
  assert property (@(posedge clk) disable iff (!rst_n)
      tally_t'(arrived - departed - dropped) ==
      tally_t'(waiting + occupancy + TallyWidth'(time_fifo_drops)));

  // Exactly the packets beyond the free places are dropped
  if (CHECK_FULL_DROP) begin : g_full_drop
    a_drop_only_when_full :
    assert property (@(posedge clk) disable iff (!rst_n) drop_now == excess);
  end

  // State the induction needs
  a_mirror :
  assert property (@(posedge clk) disable iff (!rst_n)
      ref_started == u_dut.started && ref_arming == u_dut.set_delay
      && ref_load_pending == u_dut.load_pending
      && (!ref_load_pending || ref_load == u_dut.load_value));
  a_word_index :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.word_index == '0
      || (u_dut.word_index != 2'd3 && !u_dut.fifo_empty && u_dut.head.type_code != PACKET_CARRY));
  a_fifo_bounded :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(occupancy) <= TIME_FIFO_DEPTH);

  // Watched carry
  //
  // The solver picks one carry. We note its expected word and, when it reaches
  // the FIFO, the packets already there. It must leave right after those, so no
  // PPS, UTC or burst packet that arrived with it or later can pass it, and it must
  // leave intact. A carry that meets a full FIFO must raise a drop pulse.
  if (CHECK_ORDER) begin : g_order
    logic                         armed;
    logic                         tracking;
    logic                         left;
    logic                         expect_load;
    logic   [HALF_TIME_WIDTH-1:0] expect_stime;
    tally_t                       ahead;
    logic                         packet_start;
    logic                         watched_head;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        packet_start <= 1'b1;
      end else if (time_word.valid && time_ready) begin
        packet_start <= time_word.last;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        armed        <= 1'b0;
        tracking     <= 1'b0;
        left         <= 1'b0;
        expect_load  <= 1'b0;
        expect_stime <= '0;
        ahead        <= '0;
      end else begin
        armed <= 1'b0;
        if (watch && ref_carry && !armed && !tracking) begin
          armed        <= 1'b1;
          expect_load  <= ref_carry_load;
          expect_stime <= ref_count[TIME_WIDTH-1:HALF_TIME_WIDTH];
        end
        if (armed && room != '0) begin
          tracking <= 1'b1;
          ahead    <= occupancy - TallyWidth'(departure);
        end
        if (tracking && departure) begin
          if (ahead == '0) begin
            tracking <= 1'b0;
            left     <= 1'b1;
          end else begin
            ahead <= ahead - 1'b1;
          end
        end
      end
    end

    assign watched_head = tracking && ahead == '0 && time_word.valid;

    // Where the watched carry is held inside the time base
    logic [$clog2(TIME_FIFO_DEPTH)-1:0] watched_slot;
    logic                               stored_match;
    logic                               waiting_match;

    assign watched_slot = u_dut.fifo_read_ptr[$clog2(
        TIME_FIFO_DEPTH
    )-1:0] + ahead[$clog2(
        TIME_FIFO_DEPTH
    )-1:0];
    assign stored_match = u_dut.fifo_mem[watched_slot].type_code == PACKET_CARRY
        && u_dut.fifo_mem[watched_slot].load == expect_load
        && u_dut.fifo_mem[watched_slot].stime == expect_stime;
    assign waiting_match = u_dut.carry_staged && u_dut.carry_packet.type_code == PACKET_CARRY
        && u_dut.carry_packet.load == expect_load && u_dut.carry_packet.stime == expect_stime;

    a_watched_first :
    assert property (@(posedge clk) disable iff (!rst_n) !watched_head || packet_start);
    a_watched_word :
    assert property (@(posedge clk) disable iff (!rst_n)
        !watched_head || (time_word.last && time_word.data[28:26] == PACKET_CARRY
          && time_word.data[25] == expect_load && time_word.data[23:0] == expect_stime));
    a_watched_in_place :
    assert property (@(posedge clk) disable iff (!rst_n) !tracking || 32'(ahead) < 32'(occupancy));
    a_watched_stored :
    assert property (@(posedge clk) disable iff (!rst_n) !tracking || stored_match);
    a_watched_waiting :
    assert property (@(posedge clk) disable iff (!rst_n) !armed || waiting_match);
    a_packet_start :
    assert property (@(posedge clk) disable iff (!rst_n) packet_start == (u_dut.word_index == '0));
    a_watched_drop :
    assert property (@(posedge clk) disable iff (!rst_n) !(armed && room == '0) || drop_now != '0);

    c_watched_left :
    cover property (@(posedge clk) disable iff (!rst_n) left && !expect_load);
    c_watched_behind :
    cover property (@(posedge clk) disable iff (!rst_n) departure && tracking && ahead == '0
        && occupancy > 8'd1);
  end

  // Two, three and four packets dropped in one cycle, reached only with the FIFO filled
  if (FILL_ONLY) begin : g_drop_covers
    c_two_dropped :
    cover property (@(posedge clk) disable iff (!rst_n) time_fifo_drops == 3'd2);
    c_three_dropped :
    cover property (@(posedge clk) disable iff (!rst_n) time_fifo_drops == 3'd3);
    c_four_dropped :
    cover property (@(posedge clk) disable iff (!rst_n) time_fifo_drops == 3'd4);
  end

  c_wrap_and_pps :
  cover property (@(posedge clk) disable iff (!rst_n) carry_arrival && pps_arrival && !ref_carry_load);

  logic unused_outputs;
  assign unused_outputs = ^{time_code, pps_period};

endmodule
