// Record control of the snapshot unit: arming, the fill, the record window in the ring, the
// freeze and the packet words. The candidates are decided in hdq_snap_decide and the flags of
// the status word kept in hdq_snap_window. Sample numbers are the unit's ring count, which
// TIME_SET never moves.
module hdq_snap_record
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES              = NUM_LANES,
    parameter  int unsigned CAPTURES           = SNAP_CHANNELS,
    parameter  int unsigned REGION_WORDS       = SNAP_REGION_WORDS,
    parameter  int unsigned SAMPLE_COUNT_WIDTH = 12,
    localparam int unsigned CaptureWidth       = $clog2(CAPTURES),
    localparam int unsigned RegionWidth        = $clog2(REGION_WORDS),
    localparam int unsigned PairWidth          = SAMPLE_COUNT_WIDTH - 1,
    localparam int unsigned Channels           = LANES * NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // The budget and burst are the scheduler's, the trigger's level, range and instances are
    // not recorded, and the time base's phase and strobe come in as tap_start
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_snap_cfg_t      snap_cfg,
    input hdq_burst_trigger_t burst_trigger,
    input hdq_time_t          time_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input hdq_snap_cmd_t      snap_cmd,
    input hdq_snap_prescale_t snap_prescale,

    // Opens, one cycle after the trigger status of their qualifying sample
    input hdq_snap_open_t [LANES-1:0] open,

    // Sources of the record flags
    input logic [Channels-1:0] settings_take,
    input logic [   LANES-1:0] test_pattern,
    input logic                realign,

    // Capture side
    input  logic                                   tap_start,
    input  logic [ SAMPLE_COUNT_WIDTH-1:0]         count,
    input  logic                                   pair_done,
    input  logic [          PairWidth-1:0]         pair_index,
    input  logic [           CAPTURES-1:0]         pair_invalid_low,
    input  logic [           CAPTURES-1:0]         pair_invalid_high,
    output logic                                   pair_write,
    input  logic                                   write_busy,
    output snap_tap_e                              tap,
    output logic [           CAPTURES-1:0]         capture_enable,
    output logic [           CAPTURES-1:0][CHANNEL_WIDTH-1:0] capture_channel,

    // Readout side
    output logic                                                       readout_start,
    output logic [RegionWidth-1:0]                                     first_word,
    output logic [WAVE_WORDS_WIDTH-1:0]                                sample_words,
    output logic [CAPTURES-1:0][WAVE_HEAD_WORDS-1:0][STREAM_WIDTH-1:0] head,
    output logic [CAPTURES-1:0][STREAM_WIDTH-1:0]                      status,
    output logic                                                       cut,
    input  logic                                                       on_stream,
    input  logic                                                       readout_busy,
    input  logic                                                       readout_done,

    output hdq_snap_status_t snap_status
);

  localparam int unsigned Width = SAMPLE_COUNT_WIDTH;
  localparam int unsigned PreWidth = SNAP_PRE_WIDTH;
  localparam int unsigned LengthWidth = SNAP_LENGTH_WIDTH;
  localparam int unsigned PrescaleWidth = SNAP_PRESCALE_WIDTH;
  localparam int unsigned MissWidth = SNAP_MISS_WIDTH;
  localparam int unsigned DistanceWidth = QUAL_WIDTH + 1;
  // Header words 1 and 3: the burst number, trigger channel and reference time bits 47:32, and
  // LENGTH in bits 26:16 and the PRE used in bits 9:0
  localparam int unsigned TimeHighWidth = TIME_WIDTH - STREAM_WIDTH;
  localparam int unsigned NumberPadWidth = STREAM_WIDTH - BURST_NUMBER_WIDTH - CHANNEL_WIDTH -
      TimeHighWidth;
  localparam int unsigned LengthPadWidth = STREAM_WIDTH / 2 - LengthWidth;
  localparam int unsigned PrePadWidth = STREAM_WIDTH / 2 - PreWidth;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_ARMED,
    STATE_FILLING,
    STATE_FROZEN,
    STATE_SENDING
  } record_state_e;

  function automatic logic negative(input logic [Width-1:0] difference);
    return difference[Width-1];
  endfunction

  record_state_e state;

  // Arming. ARM and ABORT wait for a packet on the stream and drop everything else. The
  // settings are taken in the arming cycle, and the unit is armed from the fill start, the
  // period after the next one, which the decision of that period already sees. Armings a
  // period apart wait for their own fill starts, so we keep two, each with its mode.
  snap_mode_e                          mode;
  logic                                burst_source;
  logic       [      Channels-1:0]     trig_mask;
  logic       [ PrescaleWidth-1:0]     prescale;
  logic       [      PreWidth-1:0]     pre;
  logic       [      PreWidth-1:0]     pre_plus_one;
  logic       [   LengthWidth-1:0]     length;
  logic                                command;
  logic                                cut_pending;
  logic                                arm_now;
  logic                                arm_wait;
  logic                                fill_due;
  logic                                fill_due_off;
  logic                                fill_later;
  logic                                fill_later_off;
  logic       [         Width-1:0]     fill_start;
  logic                                fill_now;
  logic                                go_idle;

  assign command = snap_cmd.arm || snap_cmd.abort_record;
  assign cut = command && state == STATE_SENDING && readout_busy;
  assign arm_now = (command && !(state == STATE_SENDING && on_stream)) ||
      (readout_done && (cut_pending || command || mode == SNAP_CONTINUOUS));
  assign go_idle = readout_done && !cut_pending && !command && mode != SNAP_CONTINUOUS;

  // The end of a SINGLE record, like an arming, reaches the candidates from the decision of
  // the period after the next one
  logic             idle_wait;
  logic [Width-1:0] idle_next;
  logic             idle_now;

  assign idle_now = idle_wait && tap_start && count + 1'b1 == idle_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      idle_wait <= 1'b0;
      idle_next <= '0;
    end else if (go_idle) begin
      idle_wait <= 1'b1;
      idle_next <= count + Width'(2);
    end else if (idle_now || fill_now) begin
      idle_wait <= 1'b0;
    end
  end

  assign fill_now = fill_due && tap_start;
  assign arm_wait = fill_due || fill_later;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode            <= SNAP_OFF;
      tap             <= TAP_RAW;
      burst_source    <= 1'b0;
      trig_mask       <= '0;
      prescale        <= PrescaleWidth'(1);
      pre             <= '0;
      pre_plus_one    <= PreWidth'(1);
      length          <= LengthWidth'(SNAP_LENGTH_MIN);
      capture_enable  <= '0;
      capture_channel <= '0;
      cut_pending     <= 1'b0;
      fill_due        <= 1'b0;
      fill_due_off    <= 1'b0;
      fill_later      <= 1'b0;
      fill_later_off  <= 1'b0;
      fill_start      <= '0;
    end else begin
      if (arm_now) begin
        mode         <= snap_cfg.mode;
        tap          <= snap_cfg.tap;
        burst_source <= snap_cfg.burst_source;
        trig_mask    <= snap_cfg.trig_mask;
        prescale     <= snap_cfg.prescale;
        pre          <= snap_cfg.pre;
        pre_plus_one <= snap_cfg.pre + 1'b1;
        length       <= snap_cfg.length;
        for (int capture = 0; capture < CAPTURES; capture++) begin
          capture_enable[capture]  <= snap_cfg.capture[capture].enable;
          capture_channel[capture] <= snap_cfg.capture[capture].channel;
        end
      end

      // An arming in a tap_start cycle waits for the next one, any other for the one after
      if (tap_start) begin
        fill_due       <= fill_later || arm_now;
        fill_due_off   <= arm_now ? snap_cfg.mode == SNAP_OFF : fill_later_off;
        fill_later     <= 1'b0;
        fill_later_off <= 1'b0;
      end else if (arm_now) begin
        fill_later     <= 1'b1;
        fill_later_off <= snap_cfg.mode == SNAP_OFF;
      end
      if (fill_now) begin
        fill_start <= count + 1'b1;
      end

      if (cut && on_stream) begin
        cut_pending <= 1'b1;
      end else if (readout_done) begin
        cut_pending <= 1'b0;
      end
    end
  end

  // Periods since the fill start, saturating, so an old fill start never wraps around
  logic [Width-1:0] fill_age;
  logic             fill_old;

  assign fill_old = fill_age[Width-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_age <= '0;
    end else if (fill_now) begin
      fill_age <= '0;
    end else if (tap_start && !fill_old) begin
      fill_age <= fill_age + 1'b1;
    end
  end

  function automatic logic from_fill(input logic [Width-1:0] sample, input logic [Width-1:0] start,
                                     input logic old);
    return old || !negative(sample - start);
  endfunction

  // The same at a tap_start, which may be the fill start itself
  logic [Width-1:0] fill_start_next;
  logic             fill_old_next;

  assign fill_start_next = fill_now ? count + 1'b1 : fill_start;
  assign fill_old_next   = !fill_now && fill_old;

  // TIME_SET loads. At a tap_start the time base already shows the new period, so a load
  // shows up there as a count that is not one more than the one taken at the last tap_start.
  logic                  time_running;
  logic                  time_loaded;
  logic [TIME_WIDTH-1:0] time_next;

  assign time_loaded = tap_start && time_running && time_code.sample_count != time_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_running <= 1'b0;
      time_next    <= '0;
    end else if (tap_start) begin
      time_running <= 1'b1;
      time_next    <= time_code.sample_count + 1'b1;
    end
  end

  // Candidates and their decisions
  logic                          accept;
  snap_source_e                  accept_source;
  logic [         PairWidth-1:0] accept_first;
  logic [          PreWidth-1:0] accept_pre;
  logic [     CHANNEL_WIDTH-1:0] accept_channel;
  logic [BURST_NUMBER_WIDTH-1:0] accept_number;
  logic [     DistanceWidth-1:0] accept_distance;
  logic [        TIME_WIDTH-1:0] accept_time;
  logic [             Width-1:0] accept_period;
  logic                          report;
  logic                          report_captured;
  logic [         MissWidth-1:0] report_missed;
  logic                          counting_at_load;

  assign counting_at_load = fill_now ? !fill_due_off : state != STATE_IDLE && !idle_now;

  hdq_snap_decide #(
      .LANES             (LANES),
      .SAMPLE_COUNT_WIDTH(SAMPLE_COUNT_WIDTH)
  ) u_decide (
      .clk             (clk),
      .rst_n           (rst_n),
      .tap_start       (tap_start),
      .count           (count),
      .open            (open),
      .force_record    (snap_cmd.force_record),
      .burst_trigger   (burst_trigger),
      .sample_count    (time_code.sample_count),
      .burst_source    (burst_source),
      .trig_mask       (trig_mask),
      .prescale        (prescale),
      .pre             (pre),
      .pre_plus_one    (pre_plus_one),
      .pre_now         (arm_now ? snap_cfg.pre : pre),
      .arm_now         (arm_now),
      .prescale_active (snap_cfg.prescale),
      .prescale_start  (snap_prescale.start),
      .prescale_shadow (snap_prescale.value),
      .fill_now        (fill_now),
      .fill_start      (fill_start),
      .fill_old        (fill_old),
      .fill_start_next (fill_start_next),
      .fill_old_next   (fill_old_next),
      .counting_at_load(counting_at_load),
      .armed           (state == STATE_ARMED),
      .accept          (accept),
      .accept_source   (accept_source),
      .accept_first    (accept_first),
      .accept_pre      (accept_pre),
      .accept_channel  (accept_channel),
      .accept_number   (accept_number),
      .accept_distance (accept_distance),
      .accept_time     (accept_time),
      .accept_period   (accept_period),
      .report          (report),
      .report_captured (report_captured),
      .report_missed   (report_missed)
  );

  // The accepted candidate
  snap_source_e                           record_source;
  logic         [     CHANNEL_WIDTH-1:0]  record_trigger;
  logic         [BURST_NUMBER_WIDTH-1:0]  record_number;
  logic         [         PairWidth-1:0]  record_first;
  logic         [         PairWidth-1:0]  record_last;
  logic                                   record_last_valid;
  logic         [          PreWidth-1:0]  record_pre;
  logic         [     DistanceWidth-1:0]  record_distance;
  logic         [        TIME_WIDTH-1:0]  record_time;
  logic         [             Width-1:0]  record_decision;
  logic         [SNAP_SEQUENCE_WIDTH-1:0] record_sequence;
  logic         [SNAP_SEQUENCE_WIDTH-1:0] sequence_next;
  logic                                   time_wait;
  logic         [   HALF_TIME_WIDTH:0]    time_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_source     <= SOURCE_OPEN;
      record_trigger    <= '0;
      record_number     <= '0;
      record_first      <= '0;
      record_last       <= '0;
      record_last_valid <= 1'b0;
      record_pre        <= '0;
      record_distance   <= '0;
      record_time       <= '0;
      record_decision   <= '0;
      record_sequence   <= '0;
      time_wait         <= 1'b0;
      time_low          <= '0;
    end else begin
      // Candidates are accepted only while armed, so the last pair loads without waiting for
      // the acceptance and its wide enable
      if (state == STATE_FILLING && !record_last_valid) begin
        record_last <= record_first + PairWidth'(length >> 1) - 1'b1;
      end
      if (accept) begin
        record_first      <= accept_first;
        record_last_valid <= 1'b0;
        record_pre        <= accept_pre;
        record_sequence   <= sequence_next;
        record_time       <= accept_time;
        record_decision   <= accept_period;
        record_source     <= accept_source;
        record_trigger    <= accept_channel;
        record_number     <= accept_number;
        record_distance   <= accept_distance;
        time_wait         <= 1'b1;
      end else begin
        if (state == STATE_FILLING && !record_last_valid) begin
          record_last_valid <= 1'b1;
        end
        // Reference time, the decision's time less the distance back to the reference: the
        // low half with its borrow here, the high half below
        time_wait <= 1'b0;
        if (time_wait) begin
          time_low <= {1'b0, record_time[HALF_TIME_WIDTH-1:0]} -
              (HALF_TIME_WIDTH + 1)'(record_distance);
        end
      end
    end
  end

  // Records accepted so far, counted once the accepted one has taken its number
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sequence_next <= '0;
    end else if (time_wait) begin
      sequence_next <= sequence_next + 1'b1;
    end
  end

  logic [TIME_WIDTH-1:0] reference_time;

  assign reference_time = {
    record_time[TIME_WIDTH-1:HALF_TIME_WIDTH] - HALF_TIME_WIDTH'(time_low[HALF_TIME_WIDTH]),
    time_low[HALF_TIME_WIDTH-1:0]
  };

  // Ring writes and the freeze. Writes start with the pair that holds the fill start.
  logic [PairWidth-1:0] past_last;
  logic [PairWidth-1:0] last_written;
  logic [PairWidth-1:0] written_past;
  logic                 record_in_ring;
  logic                 pair_in_fill;
  logic                 written_any;

  assign past_last      = pair_index - record_last;
  assign written_past   = last_written - record_last;
  assign record_in_ring = record_last_valid && written_any && !written_past[PairWidth-1];
  assign pair_in_fill   = from_fill({pair_index, 1'b1}, fill_start, fill_old);

  always_comb begin
    unique case (state)
      STATE_ARMED: pair_write = pair_in_fill;
      STATE_FILLING:
      pair_write = pair_in_fill && (!record_last_valid || past_last[PairWidth-1] ||
                                    past_last == '0);
      default: pair_write = 1'b0;
    endcase
  end

  // The last pair written belongs to the fill under way, never to an earlier one
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_written <= '0;
      written_any  <= 1'b0;
    end else if (fill_now) begin
      written_any <= 1'b0;
    end else if (pair_done && pair_write) begin
      last_written <= pair_index;
      written_any  <= 1'b1;
    end
  end

  // State. An arming acts at the fill start and drops a record held until then, which waits
  // frozen rather than start a readout the arming would cut.
  logic freeze_now;

  assign freeze_now = state == STATE_FILLING && record_in_ring;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (fill_now) begin
      state <= fill_due_off ? STATE_IDLE : STATE_ARMED;
    end else begin
      unique case (state)
        STATE_ARMED: begin
          if (accept) begin
            state <= STATE_FILLING;
          end
        end
        STATE_FILLING: begin
          if (freeze_now) begin
            state <= STATE_FROZEN;
          end
        end
        STATE_FROZEN: begin
          if (readout_start) begin
            state <= STATE_SENDING;
          end
        end
        STATE_SENDING: begin
          if (idle_now) begin
            state <= STATE_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  // Record flags and the ready point
  logic window_open;
  logic ready_time;

  assign window_open = record_last_valid && !arm_wait && !arm_now &&
      state inside {STATE_FILLING, STATE_FROZEN, STATE_SENDING};

  hdq_snap_window #(
      .LANES             (LANES),
      .CAPTURES          (CAPTURES),
      .SAMPLE_COUNT_WIDTH(SAMPLE_COUNT_WIDTH)
  ) u_window (
      .clk              (clk),
      .rst_n            (rst_n),
      .count            (count),
      .pair_done        (pair_done),
      .pair_index       (pair_index),
      .pair_invalid_low (pair_invalid_low),
      .pair_invalid_high(pair_invalid_high),
      .capture_channel  (capture_channel),
      .settings_take    (settings_take),
      .test_pattern     (test_pattern),
      .realign          (realign),
      .time_loaded      (time_loaded),
      .window_open      (window_open),
      .record_first     (record_first),
      .record_last      (record_last),
      .record_decision  (record_decision),
      .readout_start    (readout_start),
      .ready_time       (ready_time),
      .status           (status)
  );

  assign readout_start = state == STATE_FROZEN && !write_busy && !arm_wait && !command &&
      ready_time;

  always_comb begin
    for (int capture = 0; capture < CAPTURES; capture++) begin
      head[capture][0] = {
        1'b0,
        INSTANCE_ID_WIDTH'(0),
        PACKET_WAVE,
        record_source,
        tap,
        CaptureWidth'(capture),
        capture_channel[capture],
        record_sequence
      };
      head[capture][1] = {
        NumberPadWidth'(0),
        record_number,
        record_trigger,
        reference_time[TIME_WIDTH-1-:TimeHighWidth]
      };
      head[capture][2] = reference_time[STREAM_WIDTH-1:0];
      head[capture][3] = {LengthPadWidth'(0), length, PrePadWidth'(0), record_pre};
    end
  end

  assign first_word   = record_first[RegionWidth-1:0];
  assign sample_words = WAVE_WORDS_WIDTH'(length >> 1);

  // Status into control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_status <= '0;
    end else begin
      snap_status.armed         <= state == STATE_ARMED;
      snap_status.filling       <= state inside {STATE_FILLING, STATE_FROZEN};
      snap_status.sending       <= state == STATE_SENDING && !idle_wait;
      snap_status.ready         <= readout_start;
      snap_status.captured      <= report && report_captured;
      snap_status.missed        <= report ? report_missed : '0;
      snap_status.corrected     <= 1'b0;
      snap_status.uncorrectable <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_record_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      record_last_valid |-> 32'(PairWidth'(record_last - record_first)) < REGION_WORDS)
  else $error("hdq_snap_record: record spans more than %0d words", REGION_WORDS);

  // Writes before the record's first pair are older samples, not the record
  logic [PairWidth-1:0] write_from_first;

  assign write_from_first = pair_index - record_first;

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_FILLING && pair_done && pair_write |->
      write_from_first[PairWidth-1] || 32'(write_from_first) < REGION_WORDS)
  else $error("hdq_snap_record: a write over the first word of the record");

  a_record_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      freeze_now |-> 32'(PairWidth'(last_written - record_first)) < REGION_WORDS)
  else $error("hdq_snap_record: the ring moved past the first word of the record");

  a_frozen_no_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {STATE_FROZEN, STATE_SENDING} |-> !pair_write)
  else $error("hdq_snap_record: ring write allowed while the record is frozen");

  a_accept_armed :
  assert property (@(posedge clk) disable iff (!rst_n) accept |-> state == STATE_ARMED)
  else $error("hdq_snap_record: a candidate accepted outside the armed state");

  a_readout_owner :
  assert property (@(posedge clk) disable iff (!rst_n) readout_busy |-> state == STATE_SENDING)
  else $error("hdq_snap_record: readout outside the sending state");

  // The latest arming reaches its fill start at the first tap_start after it when it falls in
  // a tap_start cycle, and at the second otherwise
  logic [1:0] latest_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latest_due <= '0;
    end else if (arm_now) begin
      latest_due <= tap_start ? 2'd1 : 2'd2;
    end else if (tap_start && latest_due != '0) begin
      latest_due <= latest_due - 1'b1;
    end
  end

  a_fill_in_time :
  assert property (@(posedge clk) disable iff (!rst_n) tap_start && latest_due == 2'd1 |-> fill_now)
  else $error("hdq_snap_record: an arming missed its fill start at count %0d", count);

  // The armed prescale is loaded at an arming before a fill start or a counting decision
  // reads it, so its reset value is never read
  logic prescale_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prescale_loaded <= 1'b0;
    end else if (arm_now) begin
      prescale_loaded <= 1'b1;
    end
  end

  a_prescale_loaded :
  assert property (@(posedge clk) disable iff (!rst_n)
      fill_now || (tap_start && counting_at_load) |-> prescale_loaded)
  else $error("hdq_snap_record: the armed prescale read before the first arming");
`endif

`ifdef FORMAL
  always_comb begin
    if (rst_n && accept) begin
      assert (state == STATE_ARMED);
    end
  end

  logic formal_prescale_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_prescale_loaded <= 1'b0;
    end else if (arm_now) begin
      formal_prescale_loaded <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && (fill_now || (tap_start && counting_at_load))) begin
      assert (formal_prescale_loaded);
    end
  end

  // The latest arming reaches its own fill start, with its own mode
  logic [1:0] formal_latest_due;
  logic       formal_latest_off;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_latest_due <= '0;
      formal_latest_off <= 1'b0;
    end else if (arm_now) begin
      formal_latest_due <= tap_start ? 2'd1 : 2'd2;
      formal_latest_off <= snap_cfg.mode == SNAP_OFF;
    end else if (tap_start && formal_latest_due != '0) begin
      formal_latest_due <= formal_latest_due - 1'b1;
    end
  end

  always_comb begin
    if (rst_n && tap_start && formal_latest_due == 2'd1) begin
      assert (fill_now && fill_due_off == formal_latest_off);
    end
  end
`endif

endmodule
