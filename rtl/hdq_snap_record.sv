// Record control of the snapshot unit: arming, candidates, prescale, the ready rule, the record
// window in the ring and the freeze. Candidates of one decision are a FORCE, a burst trigger
// pulse and the opens of one qualifying sample, taken in that order and then by channel over the
// four cycles of a sample period, and at most one of them is accepted. We count sample numbers
// as they appear on the tap bus, so the ring never depends on the time base.
module hdq_snap_record
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES         = NUM_LANES,
    parameter  int unsigned CAPTURES      = SNAP_CHANNELS,
    parameter  int unsigned REGION_WORDS  = SNAP_REGION_WORDS,
    parameter  int unsigned SAMPLE_COUNT_WIDTH = 12,
    localparam int unsigned CaptureWidth  = $clog2(CAPTURES),
    localparam int unsigned RegionWidth   = $clog2(REGION_WORDS),
    localparam int unsigned PairWidth     = SAMPLE_COUNT_WIDTH - 1,
    localparam int unsigned Channels      = LANES * NUM_SLOTS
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

    // Record flags
    input logic [Channels-1:0] settings_take,
    input logic                time_load,

    // Capture side
    input  logic                                  tap_start,
    input  logic [SAMPLE_COUNT_WIDTH-1:0]         count,
    input  logic                                  pair_done,
    input  logic [PairWidth-1:0]                  pair_index,
    input  logic                                  pair_clean,
    input  logic [CAPTURES-1:0]                   pair_invalid,
    output logic                                  pair_write,
    input  logic                                  write_busy,
    output logic                                  restart,
    output snap_tap_e                             tap,
    output logic [1:0]                            tap_periods,
    output logic [CAPTURES-1:0]                   capture_enable,
    output logic [CAPTURES-1:0][CHANNEL_WIDTH-1:0] capture_channel,

    // Readout side
    output logic                                                      readout_start,
    output logic [RegionWidth-1:0]                                    first_word,
    output logic [WAVE_WORDS_WIDTH-1:0]                               sample_words,
    output logic [CAPTURES-1:0][WAVE_HEAD_WORDS-1:0][STREAM_WIDTH-1:0] head,
    output logic [CAPTURES-1:0][STREAM_WIDTH-1:0]                     status,
    output logic                                                      cut,
    input  logic                                                      readout_busy,
    input  logic                                                      readout_done,

    output hdq_snap_status_t snap_status
);

  localparam int unsigned PreWidth = SNAP_PRE_WIDTH;
  localparam int unsigned LengthWidth = SNAP_LENGTH_WIDTH;
  localparam int unsigned Hold = SNAP_OPEN_DECISION - 4;
  localparam int unsigned AgeWidth = RegionWidth + 2;
  localparam int unsigned DistanceWidth = QUAL_WIDTH + 2;
  localparam int unsigned MissWidth = SNAP_MISS_WIDTH;
  localparam int unsigned WAVE_STATUS_CORRECTED = 0;
  localparam int unsigned WAVE_STATUS_UNCORRECTABLE = 1;
  localparam int unsigned WAVE_STATUS_INVALID = 2;
  localparam int unsigned WAVE_STATUS_TEST_PATTERN = 3;
  localparam int unsigned WAVE_STATUS_REALIGN = 4;
  localparam int unsigned WAVE_STATUS_SETTINGS = 5;
  localparam int unsigned WAVE_STATUS_TIME_SET = 6;

  typedef enum logic [2:0] {
    STATE_IDLE,
    STATE_FILL,
    STATE_RECORD,
    STATE_FROZEN,
    STATE_SEND
  } record_state_e;

  // Settings taken at arming
  snap_mode_e                                    mode;
  logic                                          burst_source;
  logic          [Channels-1:0]                  trig_mask;
  logic          [SNAP_PRESCALE_WIDTH-1:0]       prescale;
  logic          [PreWidth-1:0]                  pre;
  logic          [LengthWidth-1:0]               length;
  record_state_e                                 state;
  logic                                          arm_now;
  logic                                          cut_pending;
  logic                                          go_idle;

  // Arming. An ARM or ABORT during a readout cuts it and arms once it is done.
  assign cut = (snap_cmd.arm || snap_cmd.abort_record) && state == STATE_SEND;
  assign arm_now = (snap_cmd.arm && state != STATE_SEND) ||
      (snap_cmd.abort_record && state inside {STATE_FILL, STATE_RECORD, STATE_FROZEN}) ||
      (readout_done && (cut_pending || cut || mode == SNAP_CONTINUOUS));
  assign go_idle = readout_done && !cut_pending && !cut && mode != SNAP_CONTINUOUS;
  assign restart = arm_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode            <= SNAP_OFF;
      tap             <= TAP_RAW;
      burst_source    <= 1'b0;
      trig_mask       <= '0;
      prescale        <= '0;
      pre             <= '0;
      length          <= '0;
      capture_enable  <= '0;
      capture_channel <= '0;
      cut_pending     <= 1'b0;
    end else begin
      if (arm_now) begin
        mode         <= snap_cfg.mode;
        tap          <= snap_cfg.tap;
        burst_source <= snap_cfg.burst_source;
        trig_mask    <= snap_cfg.trig_mask;
        prescale     <= snap_cfg.prescale;
        pre          <= snap_cfg.pre;
        length       <= snap_cfg.length;
        for (int capture = 0; capture < CAPTURES; capture++) begin
          capture_enable[capture]  <= snap_cfg.capture[capture].enable;
          capture_channel[capture] <= snap_cfg.capture[capture].channel;
        end
      end
      if (cut) begin
        cut_pending <= 1'b1;
      end else if (readout_done) begin
        cut_pending <= 1'b0;
      end
    end
  end

  // Sample numbers count sample periods from the first sample_start after reset, in which
  // count moves on. An open's qualifying sample entered the lanes four periods before the
  // open arrives, and a FORCE or burst acts on the sample of the period it comes in.
  logic [SAMPLE_COUNT_WIDTH-1:0] open_sample;
  logic [SAMPLE_COUNT_WIDTH-1:0] entry_sample;

  assign tap_periods = (tap inside {TAP_RAW, TAP_BASELINE_SUB}) ? 2'(SNAP_TAP_EARLY_PERIODS) :
      2'(SNAP_TAP_LATE_PERIODS);
  assign open_sample = count - SAMPLE_COUNT_WIDTH'(3);
  assign entry_sample = count + SAMPLE_COUNT_WIDTH'(1);

  // Open collection, one slot a cycle. All opens of one period share their qualifying sample,
  // and each open's reference is that sample less its lag.
  typedef struct packed {
    logic [Channels-1:0]                         valid;
    logic [Channels-1:0][QUAL_WIDTH-1:0]         lag;
    logic [Channels-1:0][SAMPLE_COUNT_WIDTH-1:0] sample;
  } open_set_t;

  logic [Channels-1:0]                 collect_valid;
  logic [Channels-1:0][QUAL_WIDTH-1:0] collect_lag;
  logic [SAMPLE_COUNT_WIDTH-1:0]       collect_qualify;
  open_set_t [Hold-1:0]                held;
  logic                                candidates_on;

  assign candidates_on = mode != SNAP_OFF;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid   <= '0;
      collect_lag     <= '0;
      collect_qualify <= '0;
      held            <= '0;
    end else begin
      if (tap_start) begin
        collect_valid   <= '0;
        collect_qualify <= open_sample;
        held[0].valid   <= collect_valid;
        held[0].lag     <= collect_lag;
        for (int channel = 0; channel < Channels; channel++) begin
          held[0].sample[channel] <= collect_qualify -
              SAMPLE_COUNT_WIDTH'(collect_lag[channel]);
        end
        for (int stage = 1; stage < Hold; stage++) begin
          held[stage] <= held[stage-1];
        end
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (open[lane].valid && candidates_on &&
            trig_mask[lane*NUM_SLOTS+32'(open[lane].slot)]) begin
          collect_valid[lane*NUM_SLOTS+32'(open[lane].slot)] <= 1'b1;
          collect_lag[lane*NUM_SLOTS+32'(open[lane].slot)]   <= open[lane].lag;
        end
      end
    end
  end

  // FORCE and burst of this period, each acting on the sample that enters the lanes with it
  logic force_wait;
  logic burst_wait;
  logic [BURST_NUMBER_WIDTH-1:0] burst_number;
  logic [SAMPLE_COUNT_WIDTH-1:0] command_sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_wait     <= 1'b0;
      burst_wait     <= 1'b0;
      burst_number   <= '0;
      command_sample <= '0;
    end else begin
      if (burst_trigger.valid) begin
        burst_number <= burst_trigger.number;
      end
      if (tap_start) begin
        force_wait     <= snap_cmd.force_record && candidates_on;
        burst_wait     <= burst_trigger.valid && burst_source && candidates_on;
        command_sample <= entry_sample;
      end else begin
        force_wait <= force_wait || (snap_cmd.force_record && candidates_on);
        burst_wait <= burst_wait || (burst_trigger.valid && burst_source && candidates_on);
      end
    end
  end

  // First pair of a record: the reference less PRE, one sample earlier when that is odd
  function automatic logic [PairWidth-1:0] start_pair(input logic [SAMPLE_COUNT_WIDTH-1:0] sample,
                                                      input logic [PreWidth-1:0] pre_samples);
    logic [SAMPLE_COUNT_WIDTH-1:0] difference;
    difference = sample - SAMPLE_COUNT_WIDTH'(pre_samples);
    return PairWidth'(difference >> 1);
  endfunction

  // Decision set, taken at tap_start and worked through in the four cycles after it
  logic                                        decide;
  logic [SLOT_WIDTH-1:0]                       decide_step;
  logic                                        decide_force;
  logic                                        decide_burst;
  logic                                        decide_command;
  logic [PairWidth-1:0]                        decide_command_start;
  logic [Channels-1:0]                         decide_open;
  logic [Channels-1:0][PairWidth-1:0]          decide_start;
  logic [Channels-1:0][QUAL_WIDTH-1:0]         decide_lag;
  logic [Channels-1:0][SAMPLE_COUNT_WIDTH-1:0] decide_reference;
  logic [TIME_WIDTH-1:0]                       decide_time;
  logic [BURST_NUMBER_WIDTH-1:0]               decide_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide               <= 1'b0;
      decide_step          <= '0;
      decide_force         <= 1'b0;
      decide_burst         <= 1'b0;
      decide_command       <= '0;
      decide_command_start <= '0;
      decide_open          <= '0;
      decide_start         <= '0;
      decide_lag           <= '0;
      decide_reference     <= '0;
      decide_time          <= '0;
      decide_number        <= '0;
    end else begin
      if (tap_start) begin
        decide               <= 1'b1;
        decide_step          <= '0;
        decide_force         <= force_wait;
        decide_burst         <= burst_wait;
        decide_command       <= command_sample[0];
        decide_command_start <= start_pair(command_sample, pre);
        decide_open          <= held[Hold-1].valid;
        decide_lag           <= held[Hold-1].lag;
        decide_reference     <= held[Hold-1].sample;
        decide_time          <= time_code.sample_count;
        decide_number        <= burst_number;
        for (int channel = 0; channel < Channels; channel++) begin
          decide_start[channel] <= start_pair(held[Hold-1].sample[channel], pre);
        end
      end else begin
        decide_step <= decide_step + 1'b1;
        if (decide_step == SLOT_WIDTH'(NUM_SLOTS - 1)) begin
          decide <= 1'b0;
        end
      end
    end
  end

  // Fill: pairs written since arming, from the first clean one
  logic                 fill_started;
  logic [PairWidth-1:0] fill_first;
  logic [ AgeWidth-1:0] fill_age;
  logic                 fill_old;
  logic [PairWidth-1:0] pair_latest;

  assign fill_old = fill_age[AgeWidth-1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_started <= 1'b0;
      fill_first   <= '0;
      fill_age     <= '0;
      pair_latest  <= '0;
    end else if (arm_now) begin
      fill_started <= 1'b0;
      fill_age     <= '0;
    end else if (pair_done && pair_write) begin
      pair_latest <= pair_index;
      if (!fill_started && pair_clean) begin
        fill_started <= 1'b1;
        fill_first   <= pair_index;
      end
      if (fill_started && !fill_old) begin
        fill_age <= fill_age + 1'b1;
      end
    end
  end

  function automatic logic ready_for(input logic [PairWidth-1:0] first_pair);
    logic [PairWidth-1:0] ahead;
    ahead = first_pair - fill_first;
    return fill_started && (fill_old || !ahead[PairWidth-1]);
  endfunction

  // Candidates of this step in order: FORCE and burst in the first step, then the opens of
  // one lane by slot. Prescale keeps an open when its place since the last kept one reaches
  // the prescale, so we track how many opens are left to the next kept one.
  localparam int unsigned StepCandidates = 2 + NUM_SLOTS;

  logic [SNAP_PRESCALE_WIDTH-1:0] left;
  logic [SNAP_PRESCALE_WIDTH-1:0] left_next;
  logic [SNAP_PRESCALE_WIDTH-1:0] divisor;
  logic [      StepCandidates-1:0] step_valid;
  logic [      StepCandidates-1:0] step_kept;
  logic [      StepCandidates-1:0] step_ready;
  logic [      StepCandidates-1:0] step_accept;
  logic [      StepCandidates-1:0][PairWidth-1:0] step_start;
  logic [LANE_WIDTH-1:0] step_lane;
  logic free;
  logic taken;
  logic [2:0] opens_now;

  assign divisor = (prescale == '0) ? SNAP_PRESCALE_WIDTH'(1) : prescale;
  assign step_lane = LANE_WIDTH'(decide_step);
  assign free = state == STATE_FILL && !taken && capture_enable != '0;

  always_comb begin
    step_valid = '0;
    step_start = '0;
    step_valid[0] = decide && decide_step == '0 && decide_force;
    step_valid[1] = decide && decide_step == '0 && decide_burst;
    step_start[0] = decide_command_start;
    step_start[1] = decide_command_start;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_valid[2+slot] = decide && decide_open[32'(step_lane)*NUM_SLOTS+slot];
      step_start[2+slot] = decide_start[32'(step_lane)*NUM_SLOTS+slot];
    end
  end

  // Places of this step's opens in the prescale count, 1 for the next one to keep
  always_comb begin
    logic [SNAP_PRESCALE_WIDTH-1:0] place;
    step_kept = step_valid;
    place = '0;
    opens_now = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (step_valid[2+slot]) begin
        // The place of this open past the next kept one, 0 when it is that one
        place = SNAP_PRESCALE_WIDTH'(opens_now) + 1'b1 - left;
        step_kept[2+slot] = !place[SNAP_PRESCALE_WIDTH-1] &&
            (place == '0 || divisor == SNAP_PRESCALE_WIDTH'(1) ||
             (place == SNAP_PRESCALE_WIDTH'(2) && divisor == SNAP_PRESCALE_WIDTH'(2)) ||
             (place == SNAP_PRESCALE_WIDTH'(3) && divisor == SNAP_PRESCALE_WIDTH'(3)));
        opens_now = opens_now + 1'b1;
      end
    end
  end

  // Opens left to the next kept one after this step
  always_comb begin
    logic [SNAP_PRESCALE_WIDTH-1:0] beyond;
    logic [SNAP_PRESCALE_WIDTH-1:0] into;
    beyond = SNAP_PRESCALE_WIDTH'(opens_now) - left;
    unique case (divisor)
      SNAP_PRESCALE_WIDTH'(1): into = '0;
      SNAP_PRESCALE_WIDTH'(2): into = {{(SNAP_PRESCALE_WIDTH - 1) {1'b0}}, beyond[0]};
      SNAP_PRESCALE_WIDTH'(3): into = (beyond == SNAP_PRESCALE_WIDTH'(3)) ? '0 : beyond;
      default: into = beyond;
    endcase
    if (SNAP_PRESCALE_WIDTH'(opens_now) < left) begin
      left_next = left - SNAP_PRESCALE_WIDTH'(opens_now);
    end else begin
      left_next = divisor - into;
    end
  end

  always_comb begin
    logic free_here;
    free_here = free;
    for (int index = 0; index < StepCandidates; index++) begin
      step_ready[index]  = ready_for(step_start[index]);
      step_accept[index] = free_here && step_kept[index] && step_ready[index];
      free_here          = free_here && !step_accept[index];
    end
  end

  // Outcome of the decision, reported once its last step is done
  logic [MissWidth-1:0] missed_sum;
  logic [MissWidth-1:0] missed_step;
  logic                 accept;
  logic [$clog2(StepCandidates)-1:0] accept_index;

  always_comb begin
    missed_step  = '0;
    accept       = 1'b0;
    accept_index = '0;
    for (int index = 0; index < StepCandidates; index++) begin
      if (step_kept[index] && !step_accept[index]) begin
        missed_step = missed_step + 1'b1;
      end
    end
    for (int index = StepCandidates - 1; index >= 0; index--) begin
      if (step_accept[index]) begin
        accept       = 1'b1;
        accept_index = ($clog2(StepCandidates))'(index);
      end
    end
  end

  logic decision_end;
  assign decision_end = decide && decide_step == SLOT_WIDTH'(NUM_SLOTS - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left       <= SNAP_PRESCALE_WIDTH'(1);
      taken      <= 1'b0;
      missed_sum <= '0;
    end else begin
      if (arm_now) begin
        left <= (snap_cfg.prescale == '0) ? SNAP_PRESCALE_WIDTH'(1) : snap_cfg.prescale;
      end else if (decide) begin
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

  // Record of the accepted candidate
  snap_source_e                  record_source;
  logic [CHANNEL_WIDTH-1:0]      record_trigger;
  logic [PairWidth-1:0]          record_first;
  logic [PairWidth-1:0]          record_last;
  logic                          record_last_valid;
  logic [PreWidth-1:0]           record_pre;
  logic [BURST_NUMBER_WIDTH-1:0] record_number;
  logic [DistanceWidth-1:0]      record_distance;
  logic [TIME_WIDTH-1:0]         record_time;
  logic [SNAP_SEQUENCE_WIDTH-1:0] sequence_next;
  logic [SNAP_SEQUENCE_WIDTH-1:0] record_sequence;
  logic                          time_wait;
  logic [HALF_TIME_WIDTH:0]      time_low;

  logic                          accept_reference;
  logic [PairWidth-1:0]          accept_first;
  logic [DistanceWidth-1:0]      accept_distance;
  logic [CHANNEL_WIDTH-1:0]      accept_channel;

  always_comb begin
    accept_first     = step_start[accept_index];
    accept_channel   = '0;
    accept_reference = decide_command;
    // FORCE and burst act on the sample entering now, one period before this decision
    accept_distance  = DistanceWidth'(1);
    if (accept_index >= 2) begin
      accept_channel   = {step_lane, SLOT_WIDTH'(accept_index - 2)};
      accept_reference = decide_reference[accept_channel][0];
      accept_distance  = DistanceWidth'(SNAP_OPEN_DECISION + 1) +
          DistanceWidth'(decide_lag[accept_channel]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_source     <= SOURCE_OPEN;
      record_trigger    <= '0;
      record_first      <= '0;
      record_last       <= '0;
      record_last_valid <= 1'b0;
      record_pre        <= '0;
      record_number     <= '0;
      record_distance   <= '0;
      record_time       <= '0;
      record_sequence   <= '0;
      sequence_next     <= '0;
      time_wait         <= 1'b0;
      time_low          <= '0;
    end else begin
      if (decide && accept) begin
        record_source     <= (accept_index == 0) ? SOURCE_FORCE :
            (accept_index == 1) ? SOURCE_BURST : SOURCE_OPEN;
        record_trigger    <= accept_channel;
        record_first      <= accept_first;
        record_last_valid <= 1'b0;
        record_pre        <= pre + PreWidth'(accept_reference ^ pre[0]);
        record_number     <= (accept_index == 1) ? decide_number : '0;
        record_distance   <= accept_distance;
        record_time       <= decide_time;
        record_sequence   <= sequence_next;
        sequence_next     <= sequence_next + 1'b1;
        time_wait         <= 1'b1;
      end else begin
        if (state == STATE_RECORD && !record_last_valid) begin
          record_last       <= record_first + PairWidth'(length[LengthWidth-1:1]) - 1'b1;
          record_last_valid <= 1'b1;
        end
        // Time of the reference sample, low half then high half with its borrow
        time_wait <= 1'b0;
        if (time_wait) begin
          time_low <= {1'b0, record_time[HALF_TIME_WIDTH-1:0]} -
              (HALF_TIME_WIDTH + 1)'(record_distance);
        end
      end
    end
  end

  logic [TIME_WIDTH-1:0] reference_time;
  assign reference_time = {
    record_time[TIME_WIDTH-1:HALF_TIME_WIDTH] - HALF_TIME_WIDTH'(time_low[HALF_TIME_WIDTH]),
    time_low[HALF_TIME_WIDTH-1:0]
  };

  // Ring writes and the freeze
  logic [PairWidth-1:0] past_last;
  logic [PairWidth-1:0] written_past;
  logic                 record_in_ring;

  assign past_last = pair_index - record_last;
  assign written_past = pair_latest - record_last;
  assign record_in_ring = record_last_valid && !written_past[PairWidth-1];

  always_comb begin
    unique case (state)
      STATE_FILL: pair_write = 1'b1;
      STATE_RECORD: pair_write = !record_last_valid || past_last[PairWidth-1] || past_last == '0;
      default: pair_write = 1'b0;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
    end else if (arm_now) begin
      state <= (snap_cfg.mode == SNAP_OFF) ? STATE_IDLE : STATE_FILL;
    end else begin
      unique case (state)
        STATE_FILL: begin
          if (decide && accept) begin
            state <= STATE_RECORD;
          end
        end
        STATE_RECORD: begin
          if (record_in_ring) begin
            state <= STATE_FROZEN;
          end
        end
        STATE_FROZEN: begin
          if (!write_busy) begin
            state <= STATE_SEND;
          end
        end
        STATE_SEND: begin
          if (go_idle) begin
            state <= STATE_IDLE;
          end
        end
        default: ;
      endcase
    end
  end

  assign readout_start = state == STATE_FROZEN && !write_busy && !snap_cmd.arm &&
      !snap_cmd.abort_record;

  // Record flags: a lane without valid samples, new lane settings and TIME_SET, each from the
  // record's first sample to the freeze
  logic [CAPTURES-1:0][PairWidth-1:0] invalid_pair;
  logic [CAPTURES-1:0]                invalid_seen;
  logic [CAPTURES-1:0][PairWidth-1:0] take_pair;
  logic [CAPTURES-1:0]                take_seen;
  logic [PairWidth-1:0]               load_pair;
  logic                               load_seen;
  logic [CAPTURES-1:0]                flag_invalid;
  logic [CAPTURES-1:0]                flag_settings;
  logic                               flag_time;
  logic                               flags_open;
  logic [PairWidth-1:0]               pair_now;

  assign flags_open = state inside {STATE_FILL, STATE_RECORD};
  assign pair_now = count[SAMPLE_COUNT_WIDTH-1:1];

  function automatic logic stale(input logic [PairWidth-1:0] pair);
    logic [PairWidth-1:0] age;
    age = pair_now - pair;
    return age[PairWidth-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      invalid_pair <= '0;
      invalid_seen <= '0;
      take_pair    <= '0;
      take_seen    <= '0;
      load_pair    <= '0;
      load_seen    <= 1'b0;
    end else if (arm_now) begin
      invalid_seen <= '0;
      take_seen    <= '0;
      load_seen    <= 1'b0;
    end else if (flags_open) begin
      // An event half the count range old is dropped before its pair number can wrap
      for (int capture = 0; capture < CAPTURES; capture++) begin
        if (stale(invalid_pair[capture])) begin
          invalid_seen[capture] <= 1'b0;
        end
        if (stale(take_pair[capture])) begin
          take_seen[capture] <= 1'b0;
        end
        if (pair_done && pair_write && pair_invalid[capture]) begin
          invalid_pair[capture] <= pair_index;
          invalid_seen[capture] <= 1'b1;
        end
        if (settings_take[capture_channel[capture]]) begin
          take_pair[capture] <= pair_now;
          take_seen[capture] <= 1'b1;
        end
      end
      if (stale(load_pair)) begin
        load_seen <= 1'b0;
      end
      if (time_load) begin
        load_pair <= pair_now;
        load_seen <= 1'b1;
      end
    end
  end

  function automatic logic from_first(input logic seen, input logic [PairWidth-1:0] pair);
    logic [PairWidth-1:0] ahead;
    ahead = pair - record_first;
    return seen && !ahead[PairWidth-1];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flag_invalid  <= '0;
      flag_settings <= '0;
      flag_time     <= 1'b0;
    end else if (state == STATE_RECORD && record_in_ring) begin
      for (int capture = 0; capture < CAPTURES; capture++) begin
        flag_invalid[capture]  <= from_first(invalid_seen[capture], invalid_pair[capture]);
        flag_settings[capture] <= from_first(take_seen[capture], take_pair[capture]);
      end
      flag_time <= from_first(load_seen, load_pair);
    end
  end

  // Packet words of each capture channel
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
        4'd0, record_number, record_trigger, reference_time[TIME_WIDTH-1-:16]
      };
      head[capture][2] = reference_time[STREAM_WIDTH-1:0];
      head[capture][3] = {5'd0, length, 6'd0, record_pre};
      status[capture] = '0;
      status[capture][WAVE_STATUS_INVALID] = flag_invalid[capture];
      status[capture][WAVE_STATUS_SETTINGS] = flag_settings[capture];
      status[capture][WAVE_STATUS_TIME_SET] = flag_time;
    end
  end

  assign first_word   = record_first[RegionWidth-1:0];
  assign sample_words = WAVE_WORDS_WIDTH'(length[LengthWidth-1:1]);

  // Status into control
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_status     <= '0;
    end else begin
      snap_status.armed        <= state != STATE_IDLE;
      snap_status.filling      <= state inside {STATE_FILL, STATE_RECORD};
      snap_status.sending      <= state == STATE_SEND;
      snap_status.ready        <= readout_start;
      snap_status.captured     <= decision_end && (taken || accept);
      snap_status.missed       <= decision_end ? missed_sum + missed_step : '0;
      snap_status.corrected    <= 1'b0;
      snap_status.uncorrectable <= 1'b0;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && accept |-> state == STATE_FILL && step_ready[accept_index] &&
      step_kept[accept_index])
  else $error("hdq_snap_record: candidate accepted against the ready rule");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) decide && taken |-> !accept)
  else $error("hdq_snap_record: two candidates accepted in one decision");

  a_record_span :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_RECORD && record_last_valid |->
      32'(PairWidth'(record_last - record_first)) < REGION_WORDS)
  else $error("hdq_snap_record: record spans more than %0d words", REGION_WORDS);

  a_first_in_ring :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_done && pair_write && state == STATE_RECORD |->
      32'(PairWidth'(pair_index - record_first)) < REGION_WORDS)
  else $error("hdq_snap_record: write over the first word of the record");

  a_record_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      state == STATE_RECORD && record_in_ring |->
      32'(PairWidth'(pair_latest - record_first)) < REGION_WORDS)
  else $error("hdq_snap_record: the ring moved past the first word of the record");

  a_no_write_sending :
  assert property (@(posedge clk) disable iff (!rst_n)
      state inside {STATE_FROZEN, STATE_SEND} && pair_done |-> !pair_write)
  else $error("hdq_snap_record: ring write allowed while the record is frozen");

  a_readout_owner :
  assert property (@(posedge clk) disable iff (!rst_n) readout_busy |-> state == STATE_SEND)
  else $error("hdq_snap_record: readout outside the send state");

  a_decide_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) tap_start |-> !decide || decision_end)
  else $error("hdq_snap_record: a decision cut short by the next sample period");
`endif

endmodule
