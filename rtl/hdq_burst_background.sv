// Background of the burst trigger and the sequencer of the engine pass.
// When the counts of bin n arrive we decide each instance's restart, history, warm-up and
// latch count at once, then run the 16 averages one a cycle through a short pipeline, latch
// them on the global phase, and walk the levels: two cycles for the window step of a level
// and one cycle for each of its 16 test slots (range, then instance). Every pass takes the same
// cycles, and the result is loaded for the fixed result cycle after the tests have drained.
module hdq_burst_background
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The channel, band and counting settings belong to the count unit, and the tests'
    // thresholds to the test unit
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_burst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           enable,

    // Counts of a bin, whose values the windows hold as the level-0 windows
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_burst_bin_t                                                        bin_counts,
    input logic           [NUM_INSTANCES-1:0][BURST_BANDS-1:0][WINDOW_WIDTH-1:0] window,
    /* verilator lint_on UNUSEDSIGNAL */

    // Pass steps
    input  logic                         frozen,
    input  logic                         tests_done,
    output logic                         pass_start,
    output logic                         pass_busy,
    output logic                         window_step,
    output logic                         window_step_high,
    output logic [BURST_LEVEL_WIDTH-1:0] window_level,
    output logic                         test_slot,
    output logic                         test_group,
    output logic                         test_valid,
    output logic [BURST_LEVEL_WIDTH-1:0] test_level,
    output logic [BURST_RANGE_WIDTH-1:0] test_range,
    output logic [   INSTANCE_WIDTH-1:0] test_instance,
    output logic                         result_load,

    // Background and state of the pass
    output logic [   NUM_INSTANCES-1:0][BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] latch_previous,
    output logic [BIN_NUMBER_WIDTH-1:0]                                     bin_number,
    output logic [   NUM_INSTANCES-1:0][BURST_BANDS-1:0]                    saturated,
    output logic [   NUM_INSTANCES-1:0]                                     ready,
    output logic [   NUM_INSTANCES-1:0]                                     warming,
    output logic [   NUM_INSTANCES-1:0]                                     restart_pending
);

  localparam int unsigned StreamWidth = INSTANCE_WIDTH + BAND_WIDTH;
  localparam int unsigned SlotWidth = BURST_RANGE_WIDTH + INSTANCE_WIDTH;
  localparam int unsigned IndexWidth = StreamWidth;
  localparam logic [IndexWidth-1:0] IndexLast = '1;
  localparam int unsigned LatchCountWidth = 2;
  localparam logic [LatchCountWidth-1:0] LatchesNeeded = 2'd2;
  localparam logic [BURST_LEVEL_WIDTH-1:0] LevelLast = BURST_LEVEL_WIDTH'(BURST_LEVELS - 1);
  localparam logic [HISTORY_WIDTH-1:0] HistoryLimit = HISTORY_WIDTH'(HISTORY_MAX);
  // Registers from an average's issue to its write
  localparam int unsigned AverageStages = 5;
  localparam int unsigned WindowCycles = 2;
  localparam int unsigned TestSlots = BURST_RANGES * NUM_INSTANCES;
  // Cycles from the start of a pass to its last test issue, the same in every pass
  localparam int unsigned IssueCycles = 1 + BURST_STREAMS + AverageStages +
      BURST_LEVELS * (WindowCycles + TestSlots);
  // The timer is 0 in the cycle after the counts arrive, COUNT_LATENCY + 1 cycles after the
  // boundary, and the result register loads one cycle before the result cycle
  localparam int unsigned ResultLoad = RESULT_LATENCY - COUNT_LATENCY - 3;
  localparam int unsigned TimerWidth = $clog2(ResultLoad + 1);
  localparam int unsigned TimerOffset = COUNT_LATENCY + 1;

  typedef enum logic [2:0] {
    PASS_IDLE,
    PASS_AVERAGE,
    PASS_SETTLE,
    PASS_WINDOW,
    PASS_TEST,
    PASS_DRAIN,
    PASS_WAIT
  } pass_state_e;

  typedef enum logic [2:0] {
    AVERAGE_HOLD,
    AVERAGE_CLEAR,
    AVERAGE_SUM,
    AVERAGE_MEAN,
    AVERAGE_TRACK
  } average_mode_e;

  pass_state_e                                                                   state;
  logic          [       IndexWidth-1:0]                                         index;
  logic          [BURST_LEVEL_WIDTH-1:0]                                         level;
  logic          [       TimerWidth-1:0]                                         timer;

  logic          [    NUM_INSTANCES-1:0][  HISTORY_WIDTH-1:0]                    history;
  logic          [    NUM_INSTANCES-1:0][   WARMUP_WIDTH-1:0]                    warmup;
  logic          [    NUM_INSTANCES-1:0][LatchCountWidth-1:0]                    latch_count;
  logic          [    NUM_INSTANCES-1:0]                                         excluded;
  average_mode_e [    NUM_INSTANCES-1:0]                                         average_mode;
  logic                                                                          latch_due;
  logic                                                                          pass_frozen;

  logic          [    NUM_INSTANCES-1:0][    BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] average;
  logic          [    NUM_INSTANCES-1:0][    BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] latch_current;

  // Sequencer
  assign pass_start  = enable && state == PASS_IDLE && bin_counts.valid;
  assign pass_busy   = state != PASS_IDLE && state != PASS_WAIT;
  assign result_load = state == PASS_WAIT && timer == TimerWidth'(ResultLoad);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= PASS_IDLE;
      index <= '0;
      level <= '0;
      timer <= '0;
    end else if (!enable) begin
      state <= PASS_IDLE;
      index <= '0;
      level <= '0;
      timer <= '0;
    end else begin
      if (state != PASS_IDLE) begin
        timer <= timer + 1'b1;
      end
      unique case (state)
        PASS_IDLE: begin
          if (pass_start) begin
            state <= PASS_AVERAGE;
            index <= '0;
            level <= '0;
            timer <= '0;
          end
        end
        PASS_AVERAGE: begin
          index <= index + 1'b1;
          if (index == IndexLast) begin
            state <= PASS_SETTLE;
          end
        end
        PASS_SETTLE: begin
          index <= index + 1'b1;
          if (index == IndexWidth'(AverageStages - 1)) begin
            state <= PASS_WINDOW;
            index <= '0;
          end
        end
        PASS_WINDOW: begin
          index <= index + 1'b1;
          if (index == IndexWidth'(WindowCycles - 1)) begin
            state <= PASS_TEST;
            index <= '0;
          end
        end
        PASS_TEST: begin
          index <= index + 1'b1;
          if (index == IndexLast) begin
            if (level == LevelLast) begin
              state <= PASS_DRAIN;
            end else begin
              state <= PASS_WINDOW;
              level <= level + 1'b1;
            end
          end
        end
        PASS_DRAIN: begin
          if (tests_done) begin
            state <= PASS_WAIT;
          end
        end
        PASS_WAIT: begin
          if (result_load) begin
            state <= PASS_IDLE;
            timer <= '0;
          end
        end
        default: state <= PASS_IDLE;
      endcase
    end
  end

  // Captured bin number and saturation flags, held to the result
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_number <= '0;
      saturated  <= '0;
    end else if (!enable) begin
      bin_number <= '0;
      saturated  <= '0;
    end else if (pass_start) begin
      bin_number <= bin_counts.number;
      saturated  <= bin_counts.saturated;
    end
  end

  // Level phases: level t >= 2 steps when the low t - 1 bits of n are all ones
  logic [BURST_LEVELS-1:0] level_steps;

  always_comb begin
    level_steps = '1;
    for (int step_level = 2; step_level < BURST_LEVELS; step_level++) begin
      level_steps[step_level] = level_steps[step_level-1] && bin_number[step_level-2];
    end
  end

  // Restart, history, warm-up and latch count at the start of the pass
  logic          [    LATCH_MAX-1:0]                      latch_mask;
  logic                                                   latch_now;
  logic          [ WARMUP_WIDTH-1:0]                      warmup_limit;
  logic          [NUM_INSTANCES-1:0]                      needs_restart;
  logic          [NUM_INSTANCES-1:0][  HISTORY_WIDTH-1:0] history_next;
  logic          [NUM_INSTANCES-1:0][   WARMUP_WIDTH-1:0] warmup_next;
  logic          [NUM_INSTANCES-1:0][LatchCountWidth-1:0] latch_count_next;
  average_mode_e [NUM_INSTANCES-1:0]                      average_mode_next;

  assign latch_mask = ~({LATCH_MAX{1'b1}} << cfg.latch);
  assign latch_now = &(bin_counts.number[LATCH_MAX-1:0] | ~latch_mask);
  assign warmup_limit = WARMUP_WIDTH'(1) << cfg.tau;

  always_comb begin
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      logic                       restart;
      logic [LatchCountWidth-1:0] latch_count_base;

      needs_restart[instance_index] = bin_counts.live_lost[instance_index] ||
          bin_counts.history_restart || restart_pending[instance_index];
      restart = needs_restart[instance_index] && !frozen;

      if (restart) begin
        history_next[instance_index] = '0;
      end else if (history[instance_index] != HistoryLimit) begin
        history_next[instance_index] = history[instance_index] + 1'b1;
      end else begin
        history_next[instance_index] = history[instance_index];
      end

      if (restart) begin
        warmup_next[instance_index] = '0;
        average_mode_next[instance_index] = AVERAGE_CLEAR;
      end else if (frozen) begin
        warmup_next[instance_index] = warmup[instance_index];
        average_mode_next[instance_index] = AVERAGE_HOLD;
      end else if (warmup[instance_index] < warmup_limit) begin
        warmup_next[instance_index] = warmup[instance_index] + 1'b1;
        average_mode_next[instance_index] =
            warmup_next[instance_index] == warmup_limit ? AVERAGE_MEAN : AVERAGE_SUM;
      end else begin
        warmup_next[instance_index] = warmup[instance_index];
        average_mode_next[instance_index] = AVERAGE_TRACK;
      end

      // A latch counts once the starting mean is in place, also in the pass that places it
      latch_count_base = restart ? '0 : latch_count[instance_index];
      if (latch_now && !(warmup_next[instance_index] < warmup_limit) &&
          latch_count_base != LatchesNeeded) begin
        latch_count_next[instance_index] = latch_count_base + 1'b1;
      end else begin
        latch_count_next[instance_index] = latch_count_base;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history         <= '0;
      warmup          <= '0;
      latch_count     <= '0;
      excluded        <= '0;
      restart_pending <= '0;
      average_mode    <= {NUM_INSTANCES{AVERAGE_HOLD}};
      latch_due       <= 1'b0;
      pass_frozen     <= 1'b0;
    end else if (!enable) begin
      history         <= '0;
      warmup          <= '0;
      latch_count     <= '0;
      excluded        <= '0;
      restart_pending <= '0;
      average_mode    <= {NUM_INSTANCES{AVERAGE_HOLD}};
      latch_due       <= 1'b0;
      pass_frozen     <= 1'b0;
    end else if (pass_start) begin
      history         <= history_next;
      warmup          <= warmup_next;
      latch_count     <= latch_count_next;
      excluded        <= needs_restart;
      restart_pending <= frozen ? needs_restart : '0;
      average_mode    <= average_mode_next;
      latch_due       <= latch_now;
      pass_frozen     <= frozen;
    end
  end

  always_comb begin
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      ready[instance_index] = latch_count[instance_index] == LatchesNeeded &&
          !restart_pending[instance_index];
      warming[instance_index] = latch_count[instance_index] != LatchesNeeded &&
          !restart_pending[instance_index];
    end
  end

  // Average issue: read the running average and the bin's count of one stream
  logic                      issue;
  logic [INSTANCE_WIDTH-1:0] issue_instance;
  logic [    BAND_WIDTH-1:0] issue_band;

  assign issue = state == PASS_AVERAGE;
  assign issue_instance = index[StreamWidth-1:BAND_WIDTH];
  assign issue_band = index[BAND_WIDTH-1:0];

  logic                                read_valid;
  logic          [ INSTANCE_WIDTH-1:0] read_instance;
  logic          [     BAND_WIDTH-1:0] read_band;
  average_mode_e                       read_mode;
  logic          [  AVERAGE_WIDTH-1:0] read_average;
  logic          [BIN_COUNT_WIDTH-1:0] read_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid    <= 1'b0;
      read_instance <= '0;
      read_band     <= '0;
      read_mode     <= AVERAGE_HOLD;
      read_average  <= '0;
      read_count    <= '0;
    end else begin
      read_valid    <= issue && enable;
      read_instance <= issue_instance;
      read_band     <= issue_band;
      read_mode     <= average_mode[issue_instance];
      read_average  <= average[issue_instance][issue_band];
      read_count    <= window[issue_instance][issue_band][BIN_COUNT_WIDTH-1:0];
    end
  end

  // Warm-up adds the count, tracking takes the signed 33-bit difference (c << 16) - A as
  // (c << 16) + ~A + 1. Both adds of the pipeline run in 16-bit halves with the carry
  // registered between them.
  localparam int unsigned HalfWidth = AVERAGE_WIDTH / 2;

  logic [AVERAGE_WIDTH:0] operand_left;
  logic [AVERAGE_WIDTH:0] operand_right;
  logic                   operand_carry;

  always_comb begin
    if (read_mode == AVERAGE_TRACK) begin
      operand_left  = {1'b0, read_count, AVERAGE_FRACTION'(0)};
      operand_right = {1'b1, ~read_average};
      operand_carry = 1'b1;
    end else begin
      operand_left  = {1'b0, read_average};
      operand_right = (AVERAGE_WIDTH + 1)'(read_count);
      operand_carry = 1'b0;
    end
  end

  logic                                      low_valid;
  logic          [       INSTANCE_WIDTH-1:0] low_instance;
  logic          [           BAND_WIDTH-1:0] low_band;
  average_mode_e                             low_mode;
  logic          [        AVERAGE_WIDTH-1:0] low_average;
  logic          [              HalfWidth:0] low_sum;
  logic          [AVERAGE_WIDTH-HalfWidth:0] low_left;
  logic          [AVERAGE_WIDTH-HalfWidth:0] low_right;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_valid    <= 1'b0;
      low_instance <= '0;
      low_band     <= '0;
      low_mode     <= AVERAGE_HOLD;
      low_average  <= '0;
      low_sum      <= '0;
      low_left     <= '0;
      low_right    <= '0;
    end else begin
      low_valid <= read_valid && enable;
      low_instance <= read_instance;
      low_band <= read_band;
      low_mode <= read_mode;
      low_average <= read_average;
      low_sum      <= (HalfWidth + 1)'(operand_left[HalfWidth-1:0]) +
          (HalfWidth + 1)'(operand_right[HalfWidth-1:0]) + (HalfWidth + 1)'(operand_carry);
      low_left <= operand_left[AVERAGE_WIDTH:HalfWidth];
      low_right <= operand_right[AVERAGE_WIDTH:HalfWidth];
    end
  end

  logic                               add_valid;
  logic          [INSTANCE_WIDTH-1:0] add_instance;
  logic          [    BAND_WIDTH-1:0] add_band;
  average_mode_e                      add_mode;
  logic          [ AVERAGE_WIDTH-1:0] add_average;
  logic          [   AVERAGE_WIDTH:0] add_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      add_valid    <= 1'b0;
      add_instance <= '0;
      add_band     <= '0;
      add_mode     <= AVERAGE_HOLD;
      add_average  <= '0;
      add_value    <= '0;
    end else begin
      add_valid <= low_valid && enable;
      add_instance <= low_instance;
      add_band <= low_band;
      add_mode <= low_mode;
      add_average <= low_average;
      add_value <= {
        low_left + low_right + (AVERAGE_WIDTH - HalfWidth + 1)'(low_sum[HalfWidth]),
        low_sum[HalfWidth-1:0]
      };
    end
  end

  // Shift: the mean of the first 2^TAU bins in 16.16, or the step of a tracking average
  // rounded toward minus infinity
  logic [AVERAGE_WIDTH-1:0] shift_value;

  always_comb begin
    unique case (add_mode)
      AVERAGE_MEAN: shift_value = AVERAGE_WIDTH'(add_value << (AVERAGE_FRACTION - 32'(cfg.tau)));
      AVERAGE_TRACK: shift_value = AVERAGE_WIDTH'($unsigned($signed(add_value) >>> cfg.tau));
      default: shift_value = add_value[AVERAGE_WIDTH-1:0];
    endcase
  end

  logic                               step_valid;
  logic          [INSTANCE_WIDTH-1:0] step_instance;
  logic          [    BAND_WIDTH-1:0] step_band;
  average_mode_e                      step_mode;
  logic          [ AVERAGE_WIDTH-1:0] step_average;
  logic          [ AVERAGE_WIDTH-1:0] step_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_valid    <= 1'b0;
      step_instance <= '0;
      step_band     <= '0;
      step_mode     <= AVERAGE_HOLD;
      step_average  <= '0;
      step_value    <= '0;
    end else begin
      step_valid    <= add_valid && enable;
      step_instance <= add_instance;
      step_band     <= add_band;
      step_mode     <= add_mode;
      step_average  <= add_average;
      step_value    <= shift_value;
    end
  end

  // Tracking sum A + step, low half. The sum stays within 32 bits, as it lies between A and
  // c << 16.
  logic                               write_valid;
  logic          [INSTANCE_WIDTH-1:0] write_instance;
  logic          [    BAND_WIDTH-1:0] write_band;
  average_mode_e                      write_mode;
  logic          [       HalfWidth:0] write_low;
  logic          [     HalfWidth-1:0] write_left;
  logic          [     HalfWidth-1:0] write_right;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid    <= 1'b0;
      write_instance <= '0;
      write_band     <= '0;
      write_mode     <= AVERAGE_HOLD;
      write_low      <= '0;
      write_left     <= '0;
      write_right    <= '0;
    end else begin
      write_valid    <= step_valid && enable;
      write_instance <= step_instance;
      write_band     <= step_band;
      write_mode     <= step_mode;
      if (step_mode == AVERAGE_TRACK) begin
        write_low   <= (HalfWidth + 1)'(step_average[HalfWidth-1:0]) +
            (HalfWidth + 1)'(step_value[HalfWidth-1:0]);
        write_left <= step_average[AVERAGE_WIDTH-1:HalfWidth];
        write_right <= step_value[AVERAGE_WIDTH-1:HalfWidth];
      end else begin
        write_low   <= (HalfWidth + 1)'(step_value[HalfWidth-1:0]);
        write_left  <= '0;
        write_right <= step_value[AVERAGE_WIDTH-1:HalfWidth];
      end
    end
  end

  // Write, high half with the carry
  logic                     average_write;
  logic [AVERAGE_WIDTH-1:0] average_next;

  assign average_write = write_valid && write_mode != AVERAGE_HOLD;

  always_comb begin
    if (write_mode == AVERAGE_CLEAR) begin
      average_next = '0;
    end else begin
      average_next = {
        write_left + write_right + HalfWidth'(write_low[HalfWidth]), write_low[HalfWidth-1:0]
      };
    end
  end

  // Averages and latches
  logic latch;

  assign latch = state == PASS_WINDOW && index == '0 && level == '0 && latch_due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      average        <= '0;
      latch_current  <= '0;
      latch_previous <= '0;
    end else if (!enable) begin
      average        <= '0;
      latch_current  <= '0;
      latch_previous <= '0;
    end else begin
      if (average_write) begin
        average[write_instance][write_band] <= average_next;
      end
      if (latch) begin
        latch_previous <= latch_current;
        latch_current  <= average;
      end
    end
  end

  // Window steps and test slots
  logic [INSTANCE_WIDTH-1:0] slot_instance;
  logic [BURST_RANGE_WIDTH-1:0] slot_range;
  logic [HISTORY_WIDTH-1:0] window_bins;

  assign slot_range = index[SlotWidth-1:INSTANCE_WIDTH];
  assign slot_instance = index[INSTANCE_WIDTH-1:0];
  assign window_bins = HISTORY_WIDTH'(1) << level;

  // Level flags padded to the range of the level counter, so that no read passes their end
  localparam int unsigned LevelSlots = 1 << BURST_LEVEL_WIDTH;

  logic [LevelSlots-1:0] steps_table;
  logic [LevelSlots-1:0] enabled_table;

  assign steps_table = LevelSlots'(level_steps);
  assign enabled_table = LevelSlots'(cfg.level_en);

  assign window_step = state == PASS_WINDOW && level != '0 && steps_table[level];
  assign window_step_high = index[0];
  assign window_level = level;

  assign test_slot = state == PASS_TEST;
  assign test_group = test_slot && steps_table[level] && enabled_table[level] &&
      cfg.range_en[slot_range] && cfg.ranges[slot_range] != '0;
  assign test_valid = test_group && cfg.inst_en[slot_instance] && !excluded[slot_instance] &&
      latch_count[slot_instance] == LatchesNeeded && history[slot_instance] >= window_bins;
  assign test_level = level;
  assign test_range = slot_range;
  assign test_instance = slot_instance;

`ifndef SYNTHESIS
  // Assertions
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) enable && bin_counts.valid |-> state == PASS_IDLE)
  else $error("hdq_burst_background: counts of bin %0d arrived during a pass", bin_counts.number);

  a_pass_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pass_busy |-> TimerOffset + 32'(timer) < PASS_BOUND)
  else
    $error(
        "hdq_burst_background: pass still running %0d cycles after its boundary",
        TimerOffset + 32'(timer)
    );

  a_done_in_drain :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) tests_done |-> state == PASS_DRAIN)
  else $error("hdq_burst_background: tests done in state %s", state.name());

  a_timer_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(timer) <= ResultLoad)
  else $error("hdq_burst_background: pass timer past the result cycle");

  a_frozen_no_write :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) average_write |-> !pass_frozen)
  else $error("hdq_burst_background: average written in a frozen pass");

  a_settings_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> 32'(cfg.tau) <= TAU_MAX && 32'(cfg.latch) <= LATCH_MAX)
  else $error("hdq_burst_background: TAU %0d or LATCH %0d out of range", cfg.tau, cfg.latch);

  a_count_in_window :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      issue |-> (window[issue_instance][issue_band] >> BIN_COUNT_WIDTH) == '0)
  else $error("hdq_burst_background: level-0 window gone before its average");

  // Restarts followed apart from the design, from the restart causes and the freeze input,
  // with the bin of each instance's last restart and its warm-up since. The enable counts
  // as a restart at bin -1, so bin 0 is the first of the new histories.
  logic [NUM_INSTANCES-1:0]                       shadow_pending;
  logic [NUM_INSTANCES-1:0][BIN_NUMBER_WIDTH-1:0] shadow_restart_bin;
  logic [NUM_INSTANCES-1:0][    WARMUP_WIDTH-1:0] shadow_warmup;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_pending     <= '0;
      shadow_restart_bin <= '1;
      shadow_warmup      <= '0;
    end else if (!enable) begin
      shadow_pending     <= '0;
      shadow_restart_bin <= '1;
      shadow_warmup      <= '0;
    end else if (pass_start) begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        if ((bin_counts.live_lost[instance_index] || bin_counts.history_restart ||
             shadow_pending[instance_index]) && !frozen) begin
          shadow_pending[instance_index]     <= 1'b0;
          shadow_restart_bin[instance_index] <= bin_counts.number;
          shadow_warmup[instance_index]      <= '0;
        end else begin
          if (bin_counts.live_lost[instance_index] || bin_counts.history_restart) begin
            shadow_pending[instance_index] <= 1'b1;
          end
          if (!frozen && shadow_warmup[instance_index] < warmup_limit) begin
            shadow_warmup[instance_index] <= shadow_warmup[instance_index] + 1'b1;
          end
        end
      end
    end
  end

  for (
      genvar instance_index = 0; instance_index < NUM_INSTANCES; instance_index++
  ) begin : g_instance
    logic [BIN_NUMBER_WIDTH-1:0] bins_since_restart;
    logic [   HISTORY_WIDTH-1:0] history_expected;

    assign bins_since_restart = bin_number - shadow_restart_bin[instance_index];
    assign history_expected = bins_since_restart < BIN_NUMBER_WIDTH'(HistoryLimit) ?
        HISTORY_WIDTH'(bins_since_restart) : HistoryLimit;

    // A restart that falls in a frozen pass stays pending, and the warm-up counts only the
    // passes that are not frozen
    a_no_restart_frozen :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
        pass_start |=> restart_pending[instance_index] == shadow_pending[instance_index] &&
        warmup[instance_index] == shadow_warmup[instance_index])
    else
      $error(
          "hdq_burst_background: instance %0d pending %0d warm-up %0d, expected %0d and %0d",
          instance_index,
          restart_pending[instance_index],
          warmup[instance_index],
          shadow_pending[instance_index],
          shadow_warmup[instance_index]
      );

    // The history holds the bins since the last restart, up to HISTORY_MAX
    a_history_bins :
    assert property (@(posedge clk) disable iff (!rst_n || !enable)
        pass_start |=> history[instance_index] == history_expected)
    else
      $error(
          "hdq_burst_background: history of instance %0d is %0d at bin %0d, %0d expected",
          instance_index,
          history[instance_index],
          bin_number,
          history_expected
      );
  end

  // Tracking writes lie between the old average A and the count c << 16, which is what lets
  // the write drop the carry out of the high half. A and c are carried beside the pipeline to
  // the write, and the bounds are compared one bit wider than the average.
  localparam int unsigned ReadToWrite = 4;
  localparam int unsigned BoundWidth = AVERAGE_WIDTH + 1;

  logic [ReadToWrite-1:0][BIN_COUNT_WIDTH-1:0] bound_count;
  logic [AVERAGE_WIDTH-1:0] bound_average;
  logic [BoundWidth-1:0] bound_old;
  logic [BoundWidth-1:0] bound_target;
  logic [BoundWidth-1:0] bound_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bound_count   <= '0;
      bound_average <= '0;
    end else begin
      bound_count   <= {bound_count[ReadToWrite-2:0], read_count};
      bound_average <= step_average;
    end
  end

  assign bound_old = BoundWidth'(bound_average);
  assign bound_target = BoundWidth'(bound_count[ReadToWrite-1]) << AVERAGE_FRACTION;
  assign bound_new = BoundWidth'(average_next);

  a_track_bound :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      average_write && write_mode == AVERAGE_TRACK |->
      (bound_old <= bound_target ? bound_new >= bound_old && bound_new <= bound_target :
      bound_new >= bound_target && bound_new <= bound_old))
  else $error("hdq_burst_background: tracking average %0h out of bounds", $sampled(bound_new));
`endif

  if (IssueCycles + TimerOffset >= PASS_BOUND) begin : g_pass_check
    $error(
        "hdq_burst_background: %0d cycles of issue leave no room in the pass bound", IssueCycles
    );
  end

  if (SlotWidth != IndexWidth || ResultLoad <= IssueCycles) begin : g_index_check
    $error(
        "hdq_burst_background: slots and streams must share the index, and the result come last"
    );
  end

endmodule
