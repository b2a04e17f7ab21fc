// Record control of the snapshot unit: arming, candidates, prescale, the ready rule, the record
// window in the ring, the freeze and the record flags. Every candidate of decision period D is
// known when D starts, so we work through them in the four cycles after its tap_start: FORCE and
// burst first, then the opens of one lane a cycle, which keeps them in channel order. Sample
// numbers are the unit's ring count, which TIME_SET never moves.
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
  localparam int unsigned StepCandidates = 2 + NUM_SLOTS;
  localparam int unsigned StepIndexWidth = $clog2(StepCandidates);
  localparam int unsigned DistanceWidth = QUAL_WIDTH + 1;
  // Opens of one step counted up to NUM_SLOTS, and the prescale places beyond the next kept one
  localparam int unsigned PlaceWidth = $clog2(NUM_SLOTS + 1);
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
  // period after the next one, which the decision of that period already sees.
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
  logic       [         Width-1:0]     fill_start;
  logic       [         Width-1:0]     fill_next;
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

  assign fill_now = arm_wait && tap_start && count + 1'b1 == fill_next;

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
      arm_wait        <= 1'b0;
      fill_start      <= '0;
      fill_next       <= '0;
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
        arm_wait  <= 1'b1;
        fill_next <= count + Width'(2);
      end else if (fill_now) begin
        arm_wait   <= 1'b0;
        fill_start <= fill_next;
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

  assign fill_start_next = fill_now ? fill_next : fill_start;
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

  // Opens, collected over the period in which they arrive and decided two periods later. Every
  // open of one period qualified at the same sample, four periods before.
  typedef struct packed {
    logic [Channels-1:0]                 valid;
    logic [Channels-1:0][QUAL_WIDTH-1:0] lag;
    logic [Channels-1:0][Width-1:0]      sample;
  } open_set_t;

  logic      [Channels-1:0]                 collect_valid;
  logic      [Channels-1:0][QUAL_WIDTH-1:0] collect_lag;
  logic      [   Width-1:0]                 collect_qualify;
  open_set_t                                held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid   <= '0;
      collect_lag     <= '0;
      collect_qualify <= '0;
      held            <= '0;
    end else begin
      if (tap_start) begin
        collect_valid   <= '0;
        collect_qualify <= count - Width'(3);
        held.valid      <= collect_valid;
        held.lag        <= collect_lag;
        for (int channel = 0; channel < Channels; channel++) begin
          held.sample[channel] <= collect_qualify - Width'(collect_lag[channel]);
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (open[lane].valid) begin
          collect_valid[lane*NUM_SLOTS+32'(open[lane].slot)] <= 1'b1;
          collect_lag[lane*NUM_SLOTS+32'(open[lane].slot)]   <= open[lane].lag;
        end
      end
    end
  end

  // First pair of a record, from its reference less PRE, one sample earlier when that is odd
  function automatic logic [PairWidth-1:0] start_pair(input logic [Width-1:0] sample,
                                                      input logic [PreWidth-1:0] pre_samples);
    logic [Width-1:0] difference;
    difference = sample - Width'(pre_samples);
    return PairWidth'(difference >> 1);
  endfunction

  // First pairs of the held opens, worked out ahead so that the load only has to compare
  // them with the fill start. An arming takes its PRE at once.
  logic [Channels-1:0][PairWidth-1:0] held_start;
  logic [PreWidth-1:0]                pre_now;

  assign pre_now = arm_now ? snap_cfg.pre : pre;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_start <= '0;
    end else if (!tap_start) begin
      for (int channel = 0; channel < Channels; channel++) begin
        held_start[channel] <= start_pair(held.sample[channel], pre_now);
      end
    end
  end

  // FORCE and burst. Both are decided two tap_starts after the one before them, the FORCE on
  // the sample of that period and the bursts on the period before it. Bursts of one period are
  // candidates one after the other, and the record takes the number of the first.
  localparam int unsigned BurstCountWidth = 3;

  logic                          force_next;
  logic                          force_due;
  logic [   BurstCountWidth-1:0] bursts_next;
  logic [   BurstCountWidth-1:0] bursts_due;
  logic [BURST_NUMBER_WIDTH-1:0] number_next;
  logic [BURST_NUMBER_WIDTH-1:0] number_due;
  logic                          burst_now;
  logic [   BurstCountWidth-1:0] bursts_with_now;

  assign burst_now = burst_trigger.valid && burst_source;
  assign bursts_with_now = bursts_next + BurstCountWidth'(burst_now && bursts_next != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_next  <= 1'b0;
      force_due   <= 1'b0;
      bursts_next <= '0;
      bursts_due  <= '0;
      number_next <= '0;
      number_due  <= '0;
    end else begin
      if (tap_start) begin
        force_due   <= force_next || snap_cmd.force_record;
        force_next  <= 1'b0;
        bursts_due  <= bursts_with_now;
        bursts_next <= '0;
        number_due  <= (bursts_next == '0) ? burst_trigger.number : number_next;
      end else begin
        force_next  <= force_next || snap_cmd.force_record;
        bursts_next <= bursts_with_now;
        if (burst_now && bursts_next == '0) begin
          number_next <= burst_trigger.number;
        end
      end
    end
  end

  // Decision of period D = count + 1, taken at its tap_start
  logic                                     decide;
  logic [    SLOT_WIDTH-1:0]                decide_step;
  logic                                     decide_force;
  logic [   BurstCountWidth-1:0]            decide_bursts;
  logic [BURST_NUMBER_WIDTH-1:0]            decide_number;
  logic [         Width-1:0]                decide_period;
  logic [     PairWidth-1:0]                decide_period_start;
  logic [     PairWidth-1:0]                decide_burst_start;
  logic [      Channels-1:0]                decide_open;
  logic [      Channels-1:0][PairWidth-1:0] decide_start;
  logic [      Channels-1:0]                decide_ready;
  logic [      Channels-1:0][QUAL_WIDTH-1:0] decide_lag;
  logic [      Channels-1:0]                decide_odd;
  logic [    TIME_WIDTH-1:0]                decide_time;
  logic [ PrescaleWidth-1:0]                decide_prescale;
  logic [      PreWidth-1:0]                decide_pre;
  logic [      PreWidth-1:0]                decide_pre_plus;
  logic                                     decide_counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide              <= 1'b0;
      decide_step         <= '0;
      decide_force        <= 1'b0;
      decide_bursts       <= '0;
      decide_number       <= '0;
      decide_period       <= '0;
      decide_period_start <= '0;
      decide_burst_start  <= '0;
      decide_open         <= '0;
      decide_start        <= '0;
      decide_ready        <= '0;
      decide_lag          <= '0;
      decide_odd          <= '0;
      decide_time         <= '0;
      decide_prescale     <= PrescaleWidth'(1);
      decide_pre          <= '0;
      decide_pre_plus     <= PreWidth'(1);
      decide_counting     <= 1'b0;
    end else begin
      if (tap_start) begin
        decide              <= 1'b1;
        decide_step         <= '0;
        decide_force        <= force_due;
        decide_bursts       <= bursts_due;
        decide_number       <= number_due;
        decide_period       <= count + 1'b1;
        decide_period_start <= start_pair(count + 1'b1, pre);
        decide_burst_start  <= start_pair(count, pre);
        decide_open         <= held.valid & trig_mask;
        decide_lag          <= held.lag;
        decide_time         <= time_code.sample_count;
        decide_prescale     <= prescale;
        decide_pre          <= pre;
        decide_pre_plus     <= pre_plus_one;
        decide_counting     <= fill_now ? mode != SNAP_OFF : state != STATE_IDLE && !idle_now;
        for (int channel = 0; channel < Channels; channel++) begin
          decide_start[channel] <= held_start[channel];
          decide_ready[channel] <= fill_old_next ||
              !negative({held_start[channel], 1'b0} - fill_start_next);
          decide_odd[channel]   <= held.sample[channel][0] ^ pre[0];
        end
      end else begin
        decide_step <= decide_step + 1'b1;
        if (decide_step == SLOT_WIDTH'(NUM_SLOTS - 1)) begin
          decide <= 1'b0;
        end
      end
    end
  end

  // Candidates of one step: FORCE and burst in the first, then the opens of this step's slot
  // by lane. Prescale keeps the open whose number since the fill start is a multiple of N,
  // and we track how many opens are left to the next kept one.
  logic [PrescaleWidth-1:0]                                left;
  logic [PrescaleWidth-1:0]                                left_next;
  logic [PrescaleWidth-1:0]                                divisor;
  logic [StepCandidates-1:0]                               step_valid;
  logic [StepCandidates-1:0]                               step_kept;
  logic [StepCandidates-1:0]                               step_ready;
  logic [StepCandidates-1:0]                               step_accept;
  logic [StepCandidates-1:0][PairWidth-1:0]                step_start;
  logic [    NUM_SLOTS-1:0]                                step_open;
  logic [    NUM_SLOTS-1:0][PairWidth-1:0]                 step_open_start;
  logic [    NUM_SLOTS-1:0]                                step_open_ready;
  logic [    PlaceWidth-1:0]                               opens_now;
  logic                                                    taken;
  logic                                                    free;
  logic                                                    counting;

  // The prescale of an arming reaches the decisions loaded after it, like the other settings
  assign divisor = (decide_prescale == '0) ? PrescaleWidth'(1) : decide_prescale;
  assign counting = decide_counting;
  assign free = state == STATE_ARMED && !taken;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_open[slot]       = decide_open[32'(decide_step)*NUM_SLOTS+slot];
      step_open_start[slot] = decide_start[32'(decide_step)*NUM_SLOTS+slot];
      step_open_ready[slot] = decide_ready[32'(decide_step)*NUM_SLOTS+slot];
    end
    step_valid    = '0;
    step_valid[0] = decide && counting && decide_step == '0 && decide_force;
    step_valid[1] = decide && counting && decide_step == '0 && decide_bursts != '0;
    step_start    = '0;
    step_start[0] = decide_period_start;
    step_start[1] = decide_burst_start;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_valid[2+slot] = decide && counting && step_open[slot];
      step_start[2+slot] = step_open_start[slot];
    end
  end

  // The j-th open of the step (from 1) is kept when left is at most j and j - left is a
  // multiple of N. Both are small, so we compare left with constants and take no full add.
  logic left_small;

  assign left_small = left < PrescaleWidth'(1 << PlaceWidth);

  always_comb begin
    logic [PlaceWidth-1:0] place;
    step_kept = step_valid;
    opens_now = '0;
    place     = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (step_valid[2+slot]) begin
        opens_now = opens_now + 1'b1;
        place = opens_now - left[2:0];
        step_kept[2+slot] = left_small && left[2:0] <= opens_now &&
            (place == '0 || divisor == PrescaleWidth'(1) ||
             (place == PlaceWidth'(2) && divisor == PrescaleWidth'(2)) ||
             (place == PlaceWidth'(3) && divisor == PrescaleWidth'(3)));
      end
    end
  end

  always_comb begin
    logic [PrescaleWidth-1:0] beyond;
    logic [PrescaleWidth-1:0] into;
    beyond = PrescaleWidth'(opens_now) - left;
    unique case (divisor)
      PrescaleWidth'(1): into = '0;
      PrescaleWidth'(2): into = {{(PrescaleWidth - 1) {1'b0}}, beyond[0]};
      PrescaleWidth'(3): into = (beyond == PrescaleWidth'(3)) ? '0 : beyond;
      default: into = beyond;
    endcase
    if (PrescaleWidth'(opens_now) < left) begin
      left_next = left - PrescaleWidth'(opens_now);
    end else begin
      left_next = divisor - into;
    end
  end

  always_comb begin
    logic free_here;
    free_here = free;
    step_ready[0] = from_fill({step_start[0], 1'b0}, fill_start, fill_old);
    step_ready[1] = from_fill({step_start[1], 1'b0}, fill_start, fill_old);
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_ready[2+slot] = step_open_ready[slot];
    end
    for (int index = 0; index < StepCandidates; index++) begin
      step_accept[index] = free_here && step_kept[index] && step_ready[index];
      free_here          = free_here && !step_accept[index];
    end
  end

  // Outcome of the step
  logic [     MissWidth-1:0] missed_step;
  logic [     MissWidth-1:0] missed_sum;
  logic                      accept;
  logic [StepIndexWidth-1:0] accept_index;
  logic                      decision_end;

  // A sample period cut short by a relock ends the decision early. The steps done so far are
  // reported, and the opens of the lanes still to come are not decided.
  logic decision_cut;

  assign decision_end = decide && decide_step == SLOT_WIDTH'(NUM_SLOTS - 1);
  assign decision_cut = decide && tap_start && !decision_end;

  always_comb begin
    missed_step  = '0;
    accept       = 1'b0;
    accept_index = '0;
    for (int index = 0; index < StepCandidates; index++) begin
      if (step_kept[index] && !step_accept[index]) begin
        missed_step = missed_step + 1'b1;
      end
    end
    // Later bursts of the period share the first one's reference, so they are missed
    if (step_valid[1]) begin
      missed_step = missed_step + MissWidth'(decide_bursts - 1'b1);
    end
    for (int index = StepCandidates - 1; index >= 0; index--) begin
      if (step_accept[index]) begin
        accept       = 1'b1;
        accept_index = StepIndexWidth'(index);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left       <= PrescaleWidth'(1);
      taken      <= 1'b0;
      missed_sum <= '0;
    end else begin
      if (fill_now) begin
        left <= (prescale == '0) ? PrescaleWidth'(1) : prescale;
      end else if (decide && counting) begin
        left <= left_next;
      end
      if (tap_start) begin
        taken      <= 1'b0;
        missed_sum <= '0;
      end else if (decide) begin
        taken      <= taken || accept;
        missed_sum <= missed_sum + missed_step;
      end
    end
  end

  // The accepted candidate
  logic [CHANNEL_WIDTH-1:0] accept_channel;
  logic                     accept_odd;
  logic [    PairWidth-1:0] accept_first;

  always_comb begin
    accept_first = '0;
    for (int index = 0; index < StepCandidates; index++) begin
      if (step_accept[index]) begin
        accept_first = step_start[index];
      end
    end
  end

  assign accept_channel = {LANE_WIDTH'(decide_step), SLOT_WIDTH'(accept_index - StepIndexWidth'(2))};

  always_comb begin
    unique case (accept_index)
      StepIndexWidth'(0): accept_odd = decide_period[0] ^ decide_pre[0];
      StepIndexWidth'(1): accept_odd = !(decide_period[0] ^ decide_pre[0]);
      default: accept_odd = decide_odd[accept_channel];
    endcase
  end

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
      if (decide && accept) begin
        record_first      <= accept_first;
        record_last_valid <= 1'b0;
        record_pre        <= accept_odd ? decide_pre_plus : decide_pre;
        record_sequence   <= sequence_next;
        record_time       <= decide_time;
        record_decision   <= decide_period;
        time_wait         <= 1'b1;
        unique case (accept_index)
          StepIndexWidth'(0): begin
            record_source   <= SOURCE_FORCE;
            record_trigger  <= '0;
            record_number   <= '0;
            record_distance <= '0;
          end
          StepIndexWidth'(1): begin
            record_source   <= SOURCE_BURST;
            record_trigger  <= '0;
            record_number   <= decide_number;
            record_distance <= DistanceWidth'(1);
          end
          default: begin
            record_source   <= SOURCE_OPEN;
            record_trigger  <= accept_channel;
            record_number   <= '0;
            record_distance <= DistanceWidth'(SNAP_OPEN_DECISION) +
                DistanceWidth'(decide_lag[accept_channel]);
          end
        endcase
      end else begin
        if (state == STATE_FILLING && !record_last_valid) begin
          record_last       <= record_first + PairWidth'(length >> 1) - 1'b1;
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
      state <= (mode == SNAP_OFF) ? STATE_IDLE : STATE_ARMED;
    end else begin
      unique case (state)
        STATE_ARMED: begin
          if (decide && accept) begin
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
      snap_status.captured      <= (decision_end || decision_cut) && (taken || accept);
      snap_status.missed        <= (decision_end || decision_cut) ? missed_sum + missed_step : '0;
      snap_status.corrected     <= 1'b0;
      snap_status.uncorrectable <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Periods since the fill start, kept apart from the design's own count for the ready check
  longint unsigned armed_periods;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_periods <= 0;
    end else if (fill_now) begin
      armed_periods <= 0;
    end else if (tap_start) begin
      armed_periods <= armed_periods + 1;
    end
  end

  // Assertions
  // The record's first sample is at or after the fill start: the decision period is at most
  // as far from it as from the fill start
  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && accept |-> state == STATE_ARMED && !taken && (step_accept & ~step_kept) == '0 &&
      longint'(Width'(decide_period - {accept_first, 1'b0})) <= armed_periods)
  else $error("hdq_snap_record: candidate accepted against the ready rule");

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

  a_readout_owner :
  assert property (@(posedge clk) disable iff (!rst_n) readout_busy |-> state == STATE_SENDING)
  else $error("hdq_snap_record: readout outside the sending state");

  a_fill_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_wait |-> !negative(fill_next - count - 1'b1))
  else $error("hdq_snap_record: fill start %0d already passed at count %0d", fill_next, count);
`endif

endmodule
