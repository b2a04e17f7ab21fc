// Proof harness of the burst engine: window sums, hold-off, and the pass bound and result cycle

// The proofs check each invariant on the state of the same cycle, so that one step of
// induction is enough. Simulation runs them as concurrent assertions.
`ifdef FORMAL
`define HDQ_ENGINE_CHECK(name, expression) \
  always_comb if (rst_n) name : assert (expression);
`else
`define HDQ_ENGINE_CHECK(name, expression) \
  name : assert property (@(posedge clk) disable iff (!rst_n) expression);
`endif

module hdq_burst_engine_formal
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
#(
    // Zero leaves out the window checks or the hold-off checks, so that each runs alone
    parameter bit CHECK_WINDOWS = 1'b1,
    parameter bit CHECK_HOLDOFF = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input hdq_burst_cfg_t cfg,
    input logic enable,
    input logic boundary_request,
    input logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][BIN_COUNT_WIDTH-1:0] counts,
    input logic [NUM_INSTANCES-1:0] live_lost,
    input logic history_restart,

    // Stream whose windows are checked, held for the trace
    input logic [INSTANCE_WIDTH-1:0] watch_instance,
    input logic [    BAND_WIDTH-1:0] watch_band
);

  // Levels whose windows are checked, and bins of history they cover
  localparam int unsigned WatchLevels = 4;
  localparam int unsigned HistoryBins = 1 << (WatchLevels - 1);
  localparam int unsigned WatchSumWidth = BIN_COUNT_WIDTH + WatchLevels - 1;
  // Pass timing, in cycles from the cycle after the counts arrive
  localparam int unsigned AgeWidth = 11;
  localparam int unsigned AverageCycles = BURST_STREAMS;
  localparam int unsigned SettleCycles = 5;
  localparam int unsigned WindowCycles = 2;
  localparam int unsigned LevelCycles = WindowCycles + BURST_RANGES * NUM_INSTANCES;
  localparam int unsigned AverageDepth = 5;
  localparam int unsigned FirstWindow = AverageCycles + SettleCycles;
  localparam int unsigned DrainStart = FirstWindow + BURST_LEVELS * LevelCycles;
  localparam int unsigned VerdictDepth = 11;
  localparam int unsigned WaitStart = DrainStart + VerdictDepth;
  localparam int unsigned ResultAge = RESULT_LATENCY - COUNT_LATENCY - 2;
  localparam int unsigned SinceWidth = $clog2(BIN_CYCLES_MIN + 1);
  localparam int unsigned GapWidth = HOLDOFF_WIDTH + 1;
  // Sequencer states of the background unit
  localparam logic [2:0] StateIdle = 3'd0;
  localparam logic [2:0] StateAverage = 3'd1;
  localparam logic [2:0] StateSettle = 3'd2;
  localparam logic [2:0] StateWindow = 3'd3;
  localparam logic [2:0] StateTest = 3'd4;
  localparam logic [2:0] StateDrain = 3'd5;
  localparam logic [2:0] StateWait = 3'd6;

  typedef logic [WatchSumWidth-1:0] watch_sum_t;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Bins: a boundary comes at least BIN_CYCLES_MIN cycles after the start of its bin, and its
  // counts arrive COUNT_LATENCY cycles later, as from the count unit
  logic                                                        active;
  logic           [                 2:0]                       enable_last;
  logic           [      SinceWidth-1:0]                       since_start;
  logic                                                        bin_start;
  logic                                                        boundary;
  logic           [BIN_NUMBER_WIDTH-1:0]                       number;
  logic           [   COUNT_LATENCY-1:0]                       counts_due;
  logic           [   COUNT_LATENCY-1:0][BIN_NUMBER_WIDTH-1:0] number_due;
  hdq_burst_bin_t                                              bin_counts;

  assign bin_start = enable && !active;
  assign boundary  = enable && active && boundary_request && 32'(since_start) >= BIN_CYCLES_MIN - 1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      enable_last <= '0;
      since_start <= '0;
      number      <= '0;
      counts_due  <= '0;
      number_due  <= '0;
    end else begin
      active      <= enable;
      enable_last <= {enable_last[1:0], enable};
      if (!enable || bin_start || boundary) begin
        since_start <= '0;
      end else if (32'(since_start) < BIN_CYCLES_MIN) begin
        since_start <= since_start + 1'b1;
      end
      if (!enable) begin
        number <= '0;
      end else if (boundary) begin
        number <= number + 1'b1;
      end
      counts_due <= {counts_due[COUNT_LATENCY-2:0], boundary};
      number_due <= {number_due[COUNT_LATENCY-2:0], number};
    end
  end

  always_comb begin
    bin_counts                 = '0;
    bin_counts.valid           = counts_due[COUNT_LATENCY-1];
    bin_counts.number          = number_due[COUNT_LATENCY-1];
    bin_counts.live_lost       = live_lost;
    bin_counts.history_restart = history_restart;
    bin_counts.counts          = counts;
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      for (int band = 0; band < BURST_BANDS; band++) begin
        bin_counts.saturated[inst][band] = counts[inst][band] == '1;
      end
    end
  end

  // Environment: legal settings, changed only at a boundary or in a disabled cycle, and
  // ENABLE held for three cycles after a change, as register writes come no faster
  hdq_burst_cfg_t cfg_last;
  logic           top_level_ok;

  always_ff @(posedge clk) begin
    cfg_last <= cfg;
  end

  always_comb begin
    top_level_ok = 1'b1;
    for (int level = 0; level < BURST_LEVELS; level++) begin
      if (cfg.level_en[level] && level > 32'(cfg.latch)) begin
        top_level_ok = 1'b0;
      end
    end
  end

  m_settings_legal :
  assume property (@(posedge clk) disable iff (!rst_n)
      32'(cfg.tau) <= TAU_MAX && 32'(cfg.latch) <= LATCH_MAX && cfg.min_detectors != '0
      && 32'(cfg.min_detectors) <= NUM_INSTANCES && top_level_ok);
  m_cfg_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      cfg == cfg_last || !enable || !enable_last[0] || boundary);
  m_enable_spacing :
  assume property (@(posedge clk) disable iff (!rst_n)
      enable == enable_last[0] || enable_last[0] == enable_last[1] && enable_last[1] == enable_last[2]);
  m_watch_held :
  assume property (@(posedge clk) disable iff (!rst_n) watch_instance == $past(
      watch_instance
  ) && watch_band == $past(
      watch_band
  ));

  // Engine, wired as in the block
  logic                                                                          frozen;
  logic                                                                          tests_done;
  logic                                                                          pass_start;
  logic                                                                          pass_busy;
  logic                                                                          window_step;
  logic              [BURST_LEVEL_WIDTH-1:0]                                     window_level;
  logic                                                                          test_slot;
  logic                                                                          test_group;
  logic                                                                          test_valid;
  logic              [BURST_LEVEL_WIDTH-1:0]                                     test_level;
  logic              [BURST_RANGE_WIDTH-1:0]                                     test_range;
  logic              [   INSTANCE_WIDTH-1:0]                                     test_instance;
  logic                                                                          result_load;
  logic              [    NUM_INSTANCES-1:0][BURST_BANDS-1:0][ WINDOW_WIDTH-1:0] window;
  logic              [    NUM_INSTANCES-1:0][BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] latch_previous;
  logic              [ BIN_NUMBER_WIDTH-1:0]                                     bin_number;
  logic              [    NUM_INSTANCES-1:0][BURST_BANDS-1:0]                    saturated;
  logic              [    NUM_INSTANCES-1:0]                                     ready;
  logic              [    NUM_INSTANCES-1:0]                                     warming;
  logic              [    NUM_INSTANCES-1:0]                                     restart_pending;
  hdq_burst_result_t                                                             result;

  hdq_burst_background u_background (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .enable          (enable),
      .bin_counts      (bin_counts),
      .window          (window),
      .frozen          (frozen),
      .tests_done      (tests_done),
      .pass_start      (pass_start),
      .pass_busy       (pass_busy),
      .window_step     (window_step),
      .window_step_high(window_step_high),
      .window_level    (window_level),
      .test_slot       (test_slot),
      .test_group      (test_group),
      .test_valid      (test_valid),
      .test_level      (test_level),
      .test_range      (test_range),
      .test_instance   (test_instance),
      .result_load     (result_load),
      .latch_previous  (latch_previous),
      .bin_number      (bin_number),
      .saturated       (saturated),
      .ready           (ready),
      .warming         (warming),
      .restart_pending (restart_pending)
  );

  hdq_burst_windows u_windows (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (enable),
      .load      (pass_start),
      .counts    (bin_counts.counts),
      .step      (window_step),
      .step_high (window_step_high),
      .step_level(window_level),
      .window    (window)
  );

  hdq_burst_test u_test (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .enable         (enable),
      .pass_start     (pass_start),
      .test_slot      (test_slot),
      .test_group     (test_group),
      .test_valid     (test_valid),
      .test_level     (test_level),
      .test_range     (test_range),
      .test_instance  (test_instance),
      .result_load    (result_load),
      .frozen         (frozen),
      .tests_done     (tests_done),
      .window         (window),
      .latch_previous (latch_previous),
      .bin_number     (bin_number),
      .saturated      (saturated),
      .ready          (ready),
      .warming        (warming),
      .restart_pending(restart_pending),
      .result         (result)
  );

  // Pass model: a pass starts with every bin's counts while enabled, and its result is due
  // RESULT_LATENCY - 1 cycles after the boundary
  logic                        accepted;
  logic                        in_pass;
  logic [        AgeWidth-1:0] age;
  logic [BIN_NUMBER_WIDTH-1:0] pass_bin;
  logic                        seen;

  assign accepted = enable && bin_counts.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pass  <= 1'b0;
      age      <= '0;
      pass_bin <= '0;
      seen     <= 1'b0;
    end else if (!enable) begin
      in_pass  <= 1'b0;
      age      <= '0;
      pass_bin <= '0;
      seen     <= 1'b0;
    end else if (accepted) begin
      in_pass  <= 1'b1;
      age      <= '0;
      pass_bin <= bin_counts.number;
      seen     <= 1'b1;
    end else if (in_pass) begin
      in_pass <= 32'(age) != ResultAge;
      age     <= 32'(age) == ResultAge ? '0 : age + 1'b1;
    end
  end

  // Where the sequencer stands at each age of a pass
  typedef struct packed {
    logic [2:0] state;
    logic [3:0] index;
    logic [3:0] level;
  } place_t;

  function automatic place_t place_at(input logic running, input int unsigned pass_age);
    place_t place;
    place = '{state: StateIdle, index: '0, level: '0};
    if (!running) begin
      place.state = StateIdle;
    end else if (pass_age == ResultAge) begin
      place.level = 4'(BURST_LEVELS - 1);
    end else if (pass_age < AverageCycles) begin
      place.state = StateAverage;
      place.index = 4'(pass_age);
    end else if (pass_age < FirstWindow) begin
      place.state = StateSettle;
      place.index = 4'(pass_age - AverageCycles);
    end else if (pass_age < DrainStart) begin
      for (int unsigned level = 0; level < BURST_LEVELS; level++) begin
        int unsigned window_age;
        window_age = FirstWindow + level * LevelCycles;
        if (pass_age >= window_age && pass_age < window_age + WindowCycles) begin
          place.state = StateWindow;
          place.level = 4'(level);
          place.index = 4'(pass_age - window_age);
        end else if (pass_age >= window_age + WindowCycles && pass_age < window_age + LevelCycles)
        begin
          place.state = StateTest;
          place.level = 4'(level);
          place.index = 4'(pass_age - window_age - WindowCycles);
        end
      end
    end else begin
      place.state = pass_age < WaitStart ? StateDrain : StateWait;
      place.level = 4'(BURST_LEVELS - 1);
    end
    return place;
  endfunction

  // A test slot tag k stages down the test unit's pipeline was issued k cycles ago
  typedef struct packed {
    logic                         slot;
    logic [BURST_LEVEL_WIDTH-1:0] level;
    logic [BURST_RANGE_WIDTH-1:0] range_index;
    logic [INSTANCE_WIDTH-1:0]    instance_index;
  } slot_t;

  function automatic logic slot_issued(input logic running, input int unsigned pass_age,
                                       input int unsigned stages, input slot_t tag);
    place_t place;
    place = place_at(running && pass_age >= stages, pass_age - stages);
    if (place.state == StateTest) begin
      return tag.slot && tag.level == place.level
          && {tag.range_index, tag.instance_index} == place.index;
    end
    return !tag.slot;
  endfunction

  place_t expect_place;
  logic [2:0] expect_state;
  logic [3:0] expect_index;
  logic [3:0] expect_level;

  assign expect_place = place_at(in_pass, 32'(age));
  assign expect_state = expect_place.state;
  assign expect_index = expect_place.index;
  assign expect_level = expect_place.level;

  // Tags of the test unit's pipeline, tags[k] issued k + 1 cycles ago, and the stages of the
  // average pipeline, averages[k] issued k + 1 cycles ago
  slot_t [VerdictDepth-1:0] tags;
  logic  [AverageDepth-1:0] averages;

  always_comb begin
    for (int stage = 0; stage < VerdictDepth; stage++) begin
      tags[stage] = slot_t'({
        u_test.tag[stage+1].slot,
        u_test.tag[stage+1].level,
        u_test.tag[stage+1].range_index,
        u_test.tag[stage+1].instance_index
      });
    end
  end

  assign averages = {
    u_background.write_valid,
    u_background.step_valid,
    u_background.add_valid,
    u_background.low_valid,
    u_background.read_valid
  };

  // Pass bound and result cycle
  logic counts_find_idle;
  logic pass_bound_met;
  logic pass_quiet;
  logic result_in_place;

  always_comb begin
    counts_find_idle = !accepted || (pass_start && !in_pass);
    pass_bound_met = !pass_busy || in_pass && COUNT_LATENCY + 1 + 32'(age) < PASS_BOUND;
    pass_quiet = pass_busy || !window_step && !test_slot && !u_background.issue && averages == '0;
    for (int stage = 0; stage < VerdictDepth; stage++) begin
      pass_quiet &= pass_busy || !tags[stage].slot;
    end
    result_in_place = result.valid == (enable && in_pass && 32'(age) == ResultAge)
        && (!result.valid || result.number == pass_bin);
  end

  `HDQ_ENGINE_CHECK(a_counts_find_idle, counts_find_idle)
  `HDQ_ENGINE_CHECK(a_pass_bound, pass_bound_met)
  `HDQ_ENGINE_CHECK(a_pass_ended, pass_quiet)
  `HDQ_ENGINE_CHECK(a_result_cycle, result_in_place)

  // State the induction needs: the sequencer, the average stages and the test tags at the
  // places the age of the pass gives, the bins spaced against the age, and bin numbers
  logic pass_age_ok;
  logic sequencer_ok;
  logic averages_ok;
  logic slots_ok;
  logic spacing_ok;
  logic numbering_ok;

  always_comb begin
    pass_age_ok  = in_pass ? 32'(age) <= ResultAge : age == '0;

    sequencer_ok = 3'(u_background.state) == expect_state;
    if (in_pass && 32'(age) < ResultAge) begin
      sequencer_ok &= u_background.timer == 10'(age);
    end else begin
      sequencer_ok &= u_background.timer == '0;
    end
    if (in_pass && 32'(age) < DrainStart) begin
      sequencer_ok &= u_background.index == expect_index && u_background.level == expect_level;
    end else if (in_pass) begin
      sequencer_ok &= u_background.level == expect_level;
    end

    averages_ok = 1'b1;
    for (int stage = 0; stage < AverageDepth; stage++) begin
      averages_ok &= averages[stage] ==
          (place_at(in_pass && 32'(age) > stage, 32'(age) - stage - 1).state == StateAverage);
    end

    slots_ok = 1'b1;
    for (int stage = 0; stage < VerdictDepth; stage++) begin
      slots_ok &= slot_issued(in_pass, 32'(age), stage + 1, tags[stage]);
    end

    spacing_ok = enable_last[0] == active
        && (!in_pass || active && 32'(since_start) == COUNT_LATENCY + 32'(age))
        && (!counts_due[0] || since_start == '0 && !counts_due[1] && active)
        && (!counts_due[1] || since_start == SinceWidth'(active) && enable_last[1]);

    if (active) begin
      numbering_ok = (seen || pass_bin == '0 && !in_pass)
          && number == (seen ? pass_bin + 1'b1 : '0) + BIN_NUMBER_WIDTH'(counts_due != '0)
          && (!counts_due[0] || number_due[0] == number - 1'b1)
          && (!counts_due[1] || number_due[1] == number - 1'b1)
          && (!in_pass || u_background.bin_number == pass_bin);
    end else begin
      numbering_ok = !seen && !in_pass && number == '0 && pass_bin == '0;
    end
  end

  `HDQ_ENGINE_CHECK(a_pass_age, pass_age_ok)
  `HDQ_ENGINE_CHECK(a_sequencer, sequencer_ok)
  `HDQ_ENGINE_CHECK(a_averages_issued, averages_ok)
  `HDQ_ENGINE_CHECK(a_slots_issued, slots_ok)
  `HDQ_ENGINE_CHECK(a_spacing, spacing_ok)
  `HDQ_ENGINE_CHECK(a_numbering, numbering_ok)

  // Windows: in the test slots of a level that steps, the window of the watched stream is the
  // sum of the last 2^t bins, those before the enable counting 0
  logic [HistoryBins-1:0][BIN_COUNT_WIDTH-1:0] history;
  logic [HistoryBins-1:0][BIN_COUNT_WIDTH-1:0] history_next;

  assign history_next = {history[HistoryBins-2:0], counts[watch_instance][watch_band]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history <= '0;
    end else if (!enable) begin
      history <= '0;
    end else if (accepted) begin
      history <= history_next;
    end
  end

  // The history is an argument, so that a concurrent assertion reads its sampled value
  typedef logic [HistoryBins-1:0][BIN_COUNT_WIDTH-1:0] history_t;

  // Bins before the enable count 0. The number of bins seen is counted apart from the bin
  // number, which may wrap.
  logic [WatchLevels-1:0] bins_seen;
  logic                   history_clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_seen <= '0;
    end else if (!enable) begin
      bins_seen <= '0;
    end else if (accepted && 32'(bins_seen) < HistoryBins) begin
      bins_seen <= bins_seen + 1'b1;
    end
  end

  always_comb begin
    history_clear = 32'(bins_seen) <= HistoryBins && (bins_seen == '0) == !seen;
    for (int bin = 0; bin < HistoryBins; bin++) begin
      if (32'(bins_seen) <= bin && history[bin] != '0) begin
        history_clear = 1'b0;
      end
    end
  end

  `HDQ_ENGINE_CHECK(a_history_start, history_clear)

  function automatic watch_sum_t history_sum(input history_t recent, input int unsigned first,
                                             input int unsigned span);
    watch_sum_t sum;
    sum = '0;
    for (int unsigned bin = 0; bin < HistoryBins; bin++) begin
      if (bin >= first && bin < first + span) begin
        sum = sum + watch_sum_t'(recent[bin]);
      end
    end
    return sum;
  endfunction

  // Levels that step in the pass of bin n: 0, 1, and t >= 2 when (n + 1) mod 2^(t-1) = 0
  function automatic logic steps(input int unsigned level, input logic [BIN_NUMBER_WIDTH-1:0] bin);
    logic [BIN_NUMBER_WIDTH-1:0] next_bin;
    next_bin = bin + 1'b1;
    return level <= 1 || (next_bin & ((BIN_NUMBER_WIDTH'(1) << (level - 1)) - 1'b1)) == '0;
  endfunction

  // Bins from the pass's bin back to the last bin whose pass stepped the level
  function automatic int unsigned last_step(input int unsigned level, input logic stepped_now,
                                            input logic [BIN_NUMBER_WIDTH-1:0] bin);
    int unsigned period;
    int unsigned phase;
    period = 1 << (level - 1);
    phase  = 32'(bin + 1'b1) & (period - 1);
    return phase != 0 ? phase : stepped_now ? 0 : period;
  endfunction

  logic        [WatchLevels-1:0] level_stepped;
  watch_sum_t                    watch_window;
  logic                          window_known;
  int unsigned                   window_level_now;
  logic                          window_tested;
  logic                          window_ok;
  logic        [WatchLevels-1:0] half_ok;
  logic                          mid_step;

  always_comb begin
    logic [2:0] state;
    logic [3:0] level_now;
    state = 3'(u_background.state);
    level_now = u_background.level;

    // Between the low and the high half of a step, window and half sum are each half updated
    mid_step = in_pass && state == StateWindow && u_background.index == 4'd1 &&
        steps(32'(level_now), pass_bin);
    for (int level = 1; level < WatchLevels; level++) begin
      level_stepped[level] = !(in_pass && (state == StateAverage || state == StateSettle
          || state == StateWindow && 32'(level_now) <= level
          || state == StateTest && 32'(level_now) < level));
    end
    level_stepped[0] = 1'b1;

    // The level the window register holds in this cycle of the pass
    window_known = in_pass && !mid_step && (state == StateAverage || state == StateSettle
        || (state == StateWindow || state == StateTest) && 32'(level_now) < WatchLevels);
    window_level_now = 0;
    for (int level = 1; level < WatchLevels; level++) begin
      if (level_stepped[level] && steps(
              level, pass_bin
          ) && 32'(level_now) >= level && state != StateAverage && state != StateSettle) begin
        window_level_now = level;
      end
    end
    watch_window = history_sum(history, 0, 1 << window_level_now);

    // The property, in the test slots of a level that steps
    window_tested = test_slot && 32'(test_level) < WatchLevels && steps(32'(test_level), pass_bin);
    window_ok = !window_tested ||
        32'(window[watch_instance][watch_band]) == 32'(history_sum(history, 0, 1 << test_level));

    // Half sums and the window register against the history
    half_ok[0] = !window_known || 32'(window[watch_instance][watch_band]) == 32'(watch_window);
    half_ok[1] = mid_step && 32'(level_now) == 1
        || 32'(u_windows.g_level[1].half[watch_instance][watch_band])
        == 32'(history_sum(history, last_step(1, level_stepped[1], pass_bin), 1));
    half_ok[2] = mid_step && 32'(level_now) == 2
        || 32'(u_windows.g_level[2].half[watch_instance][watch_band])
        == 32'(history_sum(history, last_step(2, level_stepped[2], pass_bin), 2));
    half_ok[3] = mid_step && 32'(level_now) == 3
        || 32'(u_windows.g_level[3].half[watch_instance][watch_band])
        == 32'(history_sum(history, last_step(3, level_stepped[3], pass_bin), 4));
  end

  if (CHECK_WINDOWS) begin : g_windows
    `HDQ_ENGINE_CHECK(a_window_level, window_ok)
    `HDQ_ENGINE_CHECK(a_window_state, half_ok[0])
    `HDQ_ENGINE_CHECK(a_half_level1, half_ok[1])
    `HDQ_ENGINE_CHECK(a_half_level2, half_ok[2])
    `HDQ_ENGINE_CHECK(a_half_level3, half_ok[3])
  end

  // Hold-off: a trigger at bin n fires nothing in bins n + 1 to n + HOLDOFF, with the HOLDOFF
  // in force at the trigger. The gap counts bins since the last trigger's bin.
  logic                     have_trigger;
  logic [HOLDOFF_WIDTH-1:0] last_holdoff;
  logic [     GapWidth-1:0] gap;
  logic                     triggered;

  assign triggered = result.valid && result.fire;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      have_trigger <= 1'b0;
      last_holdoff <= '0;
      gap          <= '0;
    end else if (!enable) begin
      have_trigger <= 1'b0;
      last_holdoff <= '0;
      gap          <= '0;
    end else if (triggered) begin
      have_trigger <= 1'b1;
      last_holdoff <= cfg.holdoff;
      gap          <= '0;
    end else if (accepted && gap != '1) begin
      gap <= gap + 1'b1;
    end
  end

  // The hold-off count of the test unit against the last trigger
  logic [HOLDOFF_WIDTH-1:0] holdoff_model;
  logic                     holdoff_kept;
  logic                     holdoff_count_ok;
  logic                     holdoff_pass_ok;
  logic                     trigger_state_ok;

  always_comb begin
    holdoff_model = '0;
    if (have_trigger && 32'(gap) < 32'(last_holdoff)) begin
      holdoff_model = last_holdoff - HOLDOFF_WIDTH'(gap);
    end
    holdoff_kept = !triggered || !have_trigger || 32'(gap) > 32'(last_holdoff);

    // A trigger loads the count in its pass, and the model learns of it in the result cycle
    if (u_test.fired && in_pass) begin
      holdoff_count_ok = (!enable || u_test.holdoff_left == cfg.holdoff) && !u_test.pass_holdoff;
    end else if (u_test.fired) begin
      holdoff_count_ok = u_test.holdoff_left == holdoff_model && gap == '0;
    end else begin
      holdoff_count_ok = u_test.holdoff_left == holdoff_model;
    end
    holdoff_pass_ok = !in_pass
        || u_test.pass_holdoff == (have_trigger && 32'(gap) <= 32'(last_holdoff));
    trigger_state_ok = (!have_trigger || gap != '0 || !in_pass)
        && (!in_pass || !enable || cfg == cfg_last);
  end

  if (CHECK_HOLDOFF) begin : g_holdoff
    `HDQ_ENGINE_CHECK(a_holdoff, holdoff_kept)
    `HDQ_ENGINE_CHECK(a_holdoff_count, holdoff_count_ok)
    `HDQ_ENGINE_CHECK(a_holdoff_pass, holdoff_pass_ok)
    `HDQ_ENGINE_CHECK(a_trigger_state, trigger_state_ok)
  end

  logic unused;
  assign unused = ^{frozen, result, ready, warming, restart_pending, saturated, latch_previous};

endmodule

`undef HDQ_ENGINE_CHECK
