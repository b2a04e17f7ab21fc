// ADC input of one lane: four interleaved channels, one sample a cycle.
// The port is registered, the lane is delayed onto the common sample period, and each
// sample gets its channel's polarity and offset trim, a saturation flag, the ACQ_EN of
// its sample period and, in test-pattern mode, a check against the previous code of its
// channel.
module hdq_lane_in
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input logic [ADC_WIDTH-1:0] adc_data,
    input logic                 adc_ovr,
    input logic                 adc_frame,
    input logic                 adc_valid,

    output logic                  frame_seen,
    input  logic [SLOT_WIDTH-1:0] lane_delay,
    input  logic                  lane_locked,
    input  logic                  acq_enable,

    // The unit reads only its own fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_cfg_t  cfg,
    input logic      test_pattern,
    input hdq_time_t time_code,
    /* verilator lint_on UNUSEDSIGNAL */

    output hdq_sample_t sample,
    output logic        pattern_error
);

  localparam int unsigned MaxDelay = NUM_SLOTS - 1;
  localparam logic [ADC_WIDTH-1:0] FullScale = '1;

  typedef struct packed {
    logic [ADC_WIDTH-1:0] code;
    logic                 ovr;
    logic                 valid;
  } port_word_t;

  // Port registers and lane delay
  port_word_t port_q;
  port_word_t delay_q[MaxDelay];
  port_word_t aligned_q;
  port_word_t delay_taps[NUM_SLOTS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_q     <= '0;
      frame_seen <= 1'b0;
    end else begin
      port_q     <= '{code: adc_data, ovr: adc_ovr, valid: adc_valid};
      frame_seen <= adc_frame && adc_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MaxDelay; stage++) begin
        delay_q[stage] <= '0;
      end
    end else begin
      delay_q[0] <= port_q;
      for (int stage = 1; stage < MaxDelay; stage++) begin
        delay_q[stage] <= delay_q[stage-1];
      end
    end
  end

  assign delay_taps[0] = port_q;
  for (genvar stage = 0; stage < MaxDelay; stage++) begin : g_delay_tap
    assign delay_taps[stage+1] = delay_q[stage];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aligned_q <= '0;
    end else begin
      aligned_q <= delay_taps[lane_delay];
    end
  end

  // Slot count. lane_locked rises while slot 0 of the first locked sample sits in
  // aligned_q, and the count runs freely from there.
  logic                  locked_last;
  logic                  locked_before_last;
  logic                  delayed_last;
  logic                  words_locked;
  logic [SLOT_WIDTH-1:0] slot_count;
  logic [SLOT_WIDTH-1:0] slot;

  assign slot = (lane_locked && !locked_last) ? '0 : slot_count;

  // A REALIGN drops lane_locked while the words the port took before the command acts
  // are still on their way to aligned_q, one cycle of them on an undelayed lane and two
  // on a delayed one. We keep those words valid, which leaves the rise as it is. The hold
  // uses the delay of the cycle before, because a lock decided in the cycle the REALIGN
  // acts loads the new delay one cycle before the last held word.
  assign words_locked = lane_locked || locked_last || (locked_before_last && delayed_last);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_last        <= 1'b0;
      locked_before_last <= 1'b0;
      delayed_last       <= 1'b0;
      slot_count         <= '0;
    end else begin
      locked_last        <= lane_locked;
      locked_before_last <= locked_last;
      delayed_last       <= lane_delay != '0;
      slot_count         <= slot + 1'b1;
    end
  end

  // Polarity, trim and saturation
  logic                           invert;
  logic signed [  TRIM_WIDTH-1:0] trim;
  logic        [   ADC_WIDTH-1:0] corrected;
  logic signed [SAMPLE_WIDTH-1:0] trimmed;
  logic                           saturated;

  assign invert = cfg.ch[LANE*NUM_SLOTS+32'(slot)].invert;
  assign trim = cfg.ch[LANE*NUM_SLOTS+32'(slot)].trim;
  assign corrected = invert ? ~aligned_q.code : aligned_q.code;
  assign trimmed = $signed({{(SAMPLE_WIDTH - ADC_WIDTH) {1'b0}}, corrected}) + SAMPLE_WIDTH'(trim);
  assign saturated = aligned_q.ovr || corrected == FullScale;

  // ACQ_EN of each sample period
  //
  // Slot 0 of a period enters the output register two cycles after the port took its
  // latest marker, when the oldest of three cycles of history is the port cycle before
  // that marker. The four samples of the period get that value, so a CTRL write acts
  // from the first period that starts after the cycle following it. The history is kept
  // by cycle, not by slot, because the slot count jumps at a lock.
  localparam int unsigned AcqHistory = 3;

  logic [AcqHistory-1:0] acq_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acq_history <= '0;
    end else begin
      acq_history <= {acq_history[AcqHistory-2:0], acq_enable};
    end
  end

  // Test-pattern check
  logic [NUM_SLOTS-1:0]                pattern_armed;
  logic [NUM_SLOTS-1:0][ADC_WIDTH-1:0] pattern_expected;
  logic                                pattern_checked;

  assign pattern_checked = test_pattern && lane_locked && aligned_q.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_armed    <= '0;
      pattern_expected <= '0;
      pattern_error    <= 1'b0;
    end else begin
      pattern_error <= pattern_checked && pattern_armed[slot] &&
          aligned_q.code != pattern_expected[slot];
      if (!test_pattern || !lane_locked) begin
        pattern_armed <= '0;
      end else if (aligned_q.valid) begin
        pattern_armed[slot]    <= 1'b1;
        pattern_expected[slot] <= aligned_q.code + 1'b1;
      end
    end
  end

  // Output
  logic                           out_valid;
  logic        [  SLOT_WIDTH-1:0] out_slot;
  logic signed [SAMPLE_WIDTH-1:0] out_x;
  logic                           out_saturated;
  logic                           out_acq;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid     <= 1'b0;
      out_slot      <= '0;
      out_x         <= '0;
      out_saturated <= 1'b0;
      out_acq       <= 1'b0;
    end else begin
      out_valid     <= aligned_q.valid && words_locked && !test_pattern;
      out_slot      <= slot;
      out_x         <= trimmed;
      out_saturated <= saturated;
      if (slot == '0) begin
        out_acq <= acq_history[AcqHistory-1];
      end
    end
  end

  // The time base names the sample leaving this stage, so the index tag is taken as is
  assign sample = '{
          valid: out_valid,
          slot: out_slot,
          index: time_code.sample_count[INDEX_WIDTH-1:0],
          x: out_x,
          saturated: out_saturated,
          acq: out_acq
      };

  // Assertions
  assert property (@(posedge clk) disable iff (!rst_n) sample.valid |-> time_code.locked)
  else $error("lane %0d: valid sample before the time base started", LANE);

  assert property (@(posedge clk) disable iff (!rst_n) sample.valid |-> sample.slot == time_code.phase)
  else $error("lane %0d: slot %0d against common phase %0d", LANE, sample.slot, time_code.phase);

  assert property (@(posedge clk) disable iff (!rst_n) sample.slot != '0 |-> $stable(sample.acq))
  else $error("lane %0d: ACQ_EN changed inside a sample period", LANE);

  assert property (@(posedge clk) disable iff (!rst_n) pattern_error |-> $past(test_pattern))
  else $error("lane %0d: pattern error outside test-pattern mode", LANE);

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      lane_locked
  ) && lane_locked |-> slot == $past(
      slot
  ) + 1'b1)
  else $error("lane %0d: slot count skipped while locked", LANE);

endmodule
