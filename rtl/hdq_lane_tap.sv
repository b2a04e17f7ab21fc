// Snapshot tap and open candidates of one lane.
// The tap register shows one sample word a cycle, taken from the baseline output for RAW and
// BASELINE_SUB or from the shaper output for FAST and SHAPED. The early words wait one extra
// cycle, so both paths leave a whole number of sample periods after the input stage and each
// entry's slot is the common phase of its cycle.
module hdq_lane_tap
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    // The tap reads the energy shift and rise qualification of its own channels only, and
    // only an assertion reads the time code
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_cfg_t       cfg,
    input hdq_bl_sample_t bl_sample,
    input hdq_shaped_t    shaped,
    input hdq_ch_status_t status,
    input hdq_time_t      time_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input snap_tap_e      tap_select,

    output hdq_snap_tap_t  tap,
    output hdq_snap_open_t open_candidate
);

  localparam int unsigned RawWidth = SNAP_SAMPLE_WIDTH - 1;
  localparam logic [RawWidth-1:0] RawMax = {1'b0, {(RawWidth - 1) {1'b1}}};
  localparam logic [RawWidth-1:0] RawMin = {1'b1, {(RawWidth - 1) {1'b0}}};
  localparam int unsigned AboveWidth = TRAP_WIDTH - SNAP_SAMPLE_WIDTH + 1;
  localparam logic [SNAP_SAMPLE_WIDTH-1:0] ShapedMax = {1'b0, {(SNAP_SAMPLE_WIDTH - 1) {1'b1}}};
  localparam logic [SNAP_SAMPLE_WIDTH-1:0] ShapedMin = {1'b1, {(SNAP_SAMPLE_WIDTH - 1) {1'b0}}};

  logic select_early;

  assign select_early = tap_select == TAP_RAW || tap_select == TAP_BASELINE_SUB;

  // Early words, from the baseline output
  logic          [         RawWidth-1:0] raw_clipped;
  logic          [SNAP_SAMPLE_WIDTH-1:0] raw_word;
  snap_tap_e                             early_tap;
  hdq_snap_tap_t                         early_entry;
  hdq_snap_tap_t                         early_q;

  always_comb begin
    if (bl_sample.x[SAMPLE_WIDTH-1] == bl_sample.x[RawWidth-1]) begin
      raw_clipped = bl_sample.x[RawWidth-1:0];
    end else if (bl_sample.x[SAMPLE_WIDTH-1]) begin
      raw_clipped = RawMin;
    end else begin
      raw_clipped = RawMax;
    end
  end

  assign raw_word  = {bl_sample.saturated, raw_clipped};
  assign early_tap = (tap_select == TAP_RAW) ? TAP_RAW : TAP_BASELINE_SUB;

  always_comb begin
    early_entry = '{valid: bl_sample.valid, slot: bl_sample.slot, tap: early_tap, value: '0};
    if (bl_sample.valid) begin
      early_entry.value = (early_tap == TAP_RAW) ? raw_word : bl_sample.y;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      early_q <= '0;
    end else begin
      early_q <= early_entry;
    end
  end

  // Late words, from the shaper output
  logic [ENERGY_SHIFT_WIDTH-1:0] energy_shift;
  logic signed [TRAP_WIDTH-1:0] shifted;
  logic [AboveWidth-1:0] shifted_top;
  logic [SNAP_SAMPLE_WIDTH-1:0] shaped_word;
  snap_tap_e late_tap;
  hdq_snap_tap_t late_entry;

  assign energy_shift = cfg.ch[LANE*NUM_SLOTS+32'(shaped.slot)].energy_shift;
  assign shifted = shaped.trap >>> energy_shift;
  assign shifted_top = shifted[TRAP_WIDTH-1:SNAP_SAMPLE_WIDTH-1];

  always_comb begin
    if (shifted_top == '0 || shifted_top == '1) begin
      shaped_word = shifted[SNAP_SAMPLE_WIDTH-1:0];
    end else if (shifted[TRAP_WIDTH-1]) begin
      shaped_word = ShapedMin;
    end else begin
      shaped_word = ShapedMax;
    end
  end

  assign late_tap = (tap_select == TAP_FAST) ? TAP_FAST : TAP_SHAPED;

  always_comb begin
    late_entry = '{valid: shaped.valid, slot: shaped.slot, tap: late_tap, value: '0};
    if (shaped.valid) begin
      late_entry.value = (late_tap == TAP_FAST) ? shaped.fast : shaped_word;
    end
  end

  // Tap register. Each entry names the tap its word was taken from, which can differ from
  // tap_select for one cycle after a change between RAW and BASELINE_SUB.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tap <= '0;
    end else begin
      tap <= select_early ? early_q : late_entry;
    end
  end

  // Opens, one cycle after the trigger status of the qualifying sample. A channel takes a
  // new set only at an idle sample, so the rise qualification active now is the one its run
  // qualified under.
  logic [QUAL_WIDTH-1:0] rise_qual;

  assign rise_qual = cfg.ch[LANE*NUM_SLOTS+32'(status.slot)].rise_qual;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_candidate <= '0;
    end else begin
      open_candidate <= '{
          valid: status.valid && status.schmitt_open,
          slot: status.slot,
          lag: rise_qual - 1'b1
      };
    end
  end

`ifndef SYNTHESIS
  // Assertions

  // Grid jumps. A relock onto a moved grid breaks the phase count, and entries already in
  // the lane keep their old-grid slot until the late tap's latency has passed, so the slot
  // check rests from the jump for that many cycles.
  localparam int unsigned JumpRest = CYCLES_PER_SAMPLE * SNAP_TAP_LATE_PERIODS;

  logic [SLOT_WIDTH-1:0] phase_last;
  logic                  grid_jump;
  int unsigned           jump_rest;

  assign grid_jump = time_code.phase != SLOT_WIDTH'(phase_last + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_last <= '0;
      jump_rest  <= 0;
    end else begin
      phase_last <= time_code.phase;
      if (grid_jump) begin
        jump_rest <= JumpRest - 1;
      end else if (jump_rest != 0) begin
        jump_rest <= jump_rest - 1;
      end
    end
  end

  a_tap_on_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap.valid && !grid_jump && jump_rest == 0 |-> tap.slot == time_code.phase)
  else $error("hdq_lane_tap %0d: slot %0d tap entry at phase %0d", LANE, tap.slot, time_code.phase);

  a_tap_zero_invalid :
  assert property (@(posedge clk) disable iff (!rst_n) !tap.valid |-> tap.value == '0)
  else $error("hdq_lane_tap %0d: invalid sample with word %04h", LANE, tap.value);

  a_tap_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      tap
  ) && !$isunknown(
      open_candidate
  ))
  else $error("hdq_lane_tap %0d: unknown tap entry or open", LANE);

  a_open_qualified :
  assert property (@(posedge clk) disable iff (!rst_n)
    open_candidate.valid |-> open_candidate.lag != '1)
  else $error("hdq_lane_tap %0d: open with RISE_QUAL 0", LANE);
`endif

endmodule
