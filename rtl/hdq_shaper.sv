// Pole-zero corrected trapezoid and fast filters for the four channels of one lane.
// The channels share one pipeline, one delay-line RAM and one multiplier. Each
// sample fetches its three delayed taps, and its channel's p and s accumulators
// are read and written back in one stage, four cycles after the previous sample
// of that channel. A restart clears both and masks every tap that reaches back
// before it.
module hdq_shaper
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t                 cfg,
    input logic     [NUM_SLOTS-1:0] ch_restart,

    input  hdq_bl_sample_t bl_sample,
    output hdq_shaped_t    shaped
);

  localparam int unsigned NumTaps = 3;
  localparam int unsigned TapK = 0;
  localparam int unsigned TapL = 1;
  localparam int unsigned TapKL = 2;

  localparam int unsigned RingDepth = 512;
  localparam int unsigned PositionWidth = $clog2(RingDepth);
  localparam int unsigned CycleWidth = PositionWidth + SLOT_WIDTH;
  localparam int unsigned DelayWidth = $clog2(2 * MAX_RISE + MAX_FLAT + 1);
  localparam int unsigned AgeWidth = DelayWidth;

  // p is a difference of two sums of k samples, so |p| < 2^23
  localparam int unsigned AccumWidth = SAMPLE_WIDTH + RISE_WIDTH;
  localparam int unsigned NumDigits = 4;
  localparam int unsigned DigitWidth = PZ_M_WIDTH / NumDigits;
  localparam int unsigned DigitProductWidth = DigitWidth + 1 + DIFF_WIDTH;
  localparam int unsigned HalfWidth = PZ_M_WIDTH / 2;
  localparam int unsigned PartialWidth = HalfWidth + 1 + DIFF_WIDTH;

  localparam int unsigned Latency = 9;
  localparam int unsigned FastShiftWidth = 2;

  typedef struct packed {
    logic                      valid;
    logic [SLOT_WIDTH-1:0]     slot;
    logic [INDEX_WIDTH-1:0]    index;
    logic                      saturated;
    logic                      settled;
    logic                      restart;
    logic [FastShiftWidth-1:0] fast_shift;
    logic                      acq;
  } tag_t;

  typedef struct packed {
    logic [PZ_M_WIDTH-1:0]     pz_m;
    logic [PZ_SHIFT_WIDTH-1:0] pz_shift;
  } pole_zero_t;

  typedef struct packed {
    logic [SAMPLE_WIDTH-1:0]   fast;
    logic [FAST_SUM_WIDTH-1:0] fast_sum;
  } filters_t;

  // Restart requests
  //
  // A ch_restart pulse takes effect at the first sample of its slot that is on
  // bl_sample in the same cycle or later, and the new settings arrive with it.
  // An invalid sample also restarts its channel, so the next valid sample starts
  // from a zero history.
  hdq_ch_cfg_t in_cfg;
  logic [NUM_SLOTS-1:0] restart_pending;
  logic in_restart;

  assign in_cfg = cfg.ch[LANE*NUM_SLOTS+32'(bl_sample.slot)];
  assign in_restart = restart_pending[bl_sample.slot] || ch_restart[bl_sample.slot] ||
      !bl_sample.valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_pending <= '1;
    end else begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (bl_sample.slot == SLOT_WIDTH'(s)) begin
          restart_pending[s] <= !bl_sample.valid;
        end else if (ch_restart[s]) begin
          restart_pending[s] <= 1'b1;
        end
      end
    end
  end

  // Ring position, one step per sample period. Channels need not be aligned to
  // it, since each one only needs consecutive positions for its own samples.
  logic [CycleWidth-1:0] cycle_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
    end
  end

  // Sample tags
  tag_t [Latency:1] tag;
  tag_t             in_tag;
  logic             settle_done;

  assign in_tag = '{
          valid: bl_sample.valid,
          slot: bl_sample.slot,
          index: bl_sample.index,
          saturated: bl_sample.saturated,
          settled: bl_sample.settled,
          restart: in_restart,
          fast_shift: in_cfg.fast_shift,
          acq: bl_sample.acq
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else begin
      tag[1] <= in_tag;
      tag[2] <= tag[1];
      tag[2].settled <= tag[1].settled && settle_done;
      for (int i = 3; i <= Latency; i++) begin
        tag[i] <= tag[i-1];
      end
    end
  end

  // Stage 1: sample and settings
  logic [PositionWidth-1:0] position_s1;
  logic [SAMPLE_WIDTH-1:0] x_s1;
  logic [SAMPLE_WIDTH-1:0] y_s1;
  logic [RISE_WIDTH-1:0] rise_s1;
  logic [FLAT_WIDTH-1:0] flat_s1;
  trigger_mode_e mode_s1;
  pole_zero_t [5:1] pole_zero;

  always_ff @(posedge clk) begin
    position_s1  <= cycle_count[CycleWidth-1:SLOT_WIDTH];
    x_s1         <= bl_sample.x;
    y_s1         <= bl_sample.y;
    rise_s1      <= in_cfg.rise;
    flat_s1      <= in_cfg.flat;
    mode_s1      <= in_cfg.mode;
    pole_zero[1] <= '{pz_m: in_cfg.pz_m, pz_shift: in_cfg.pz_shift};
    for (int i = 2; i <= 5; i++) begin
      pole_zero[i] <= pole_zero[i-1];
    end
  end

  // Samples since the restart, saturating above the longest delay
  logic [AgeWidth-1:0] age[NUM_SLOTS];
  logic [AgeWidth-1:0] age_s1;
  logic [NumTaps-1:0][DelayWidth-1:0] delay;
  logic [NumTaps-1:0] tap_enable;

  always_comb begin
    if (tag[1].restart) begin
      age_s1 = '0;
    end else if (age[tag[1].slot] == '1) begin
      age_s1 = '1;
    end else begin
      age_s1 = age[tag[1].slot] + 1'b1;
    end
    delay[TapK]  = DelayWidth'(rise_s1);
    delay[TapL]  = DelayWidth'(rise_s1) + DelayWidth'(flat_s1);
    delay[TapKL] = delay[TapL] + DelayWidth'(rise_s1);
    for (int i = 0; i < NumTaps; i++) begin
      tap_enable[i] = age_s1 >= delay[i];
    end
    settle_done = age_s1 >= delay[TapKL];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        age[s] <= '0;
      end
    end else begin
      age[tag[1].slot] <= age_s1;
    end
  end

  // Delay line and fast filters, results in stage 3
  logic [NumTaps-1:0][SAMPLE_WIDTH-1:0] tap_s3;
  filters_t filters_s3;
  filters_t [Latency:4] filters;

  hdq_shaper_delay #(
      .NUM_TAPS      (NumTaps),
      .POSITION_WIDTH(PositionWidth),
      .DELAY_WIDTH   (DelayWidth)
  ) u_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .slot      (tag[1].slot),
      .position  (position_s1),
      .sample    (y_s1),
      .delay     (delay),
      .tap_enable(tap_enable),
      .tap       (tap_s3)
  );

  hdq_shaper_fast #(
      .SHIFT_WIDTH(FastShiftWidth)
  ) u_fast (
      .clk          (clk),
      .rst_n        (rst_n),
      .slot         (tag[1].slot),
      .restart      (tag[1].restart),
      .shift        (tag[1].fast_shift),
      .trigger_input(mode_s1 == MODE_FIXED ? x_s1 : y_s1),
      .sub_input    (y_s1),
      .fast         (filters_s3.fast),
      .fast_sum     (filters_s3.fast_sum)
  );

  always_ff @(posedge clk) begin
    filters[4] <= filters_s3;
    for (int i = 5; i <= Latency; i++) begin
      filters[i] <= filters[i-1];
    end
  end

  logic [SAMPLE_WIDTH-1:0] y_s2;
  logic [SAMPLE_WIDTH-1:0] y_s3;

  always_ff @(posedge clk) begin
    y_s2 <= y_s1;
    y_s3 <= y_s2;
  end

  // Per-channel state is read one stage ahead of its update, which keeps the
  // slot decode out of the adder paths. The same channel last wrote it three
  // cycles earlier.
  logic signed [AccumWidth-1:0] accum[NUM_SLOTS];

  // Stage 4: d = y(n) - y(n-k) - y(n-l) + y(n-k-l)
  logic signed [DIFF_WIDTH-1:0] d_s4;
  logic signed [AccumWidth-1:0] accum_before_s4;

  always_ff @(posedge clk) begin
    d_s4 <= DIFF_WIDTH'($signed(
        y_s3
    )) - DIFF_WIDTH'($signed(
        tap_s3[TapK]
    )) - DIFF_WIDTH'($signed(
        tap_s3[TapL]
    )) + DIFF_WIDTH'($signed(
        tap_s3[TapKL]
    ));
    accum_before_s4 <= tag[3].restart ? '0 : accum[tag[3].slot];
  end

  // Stage 5: p += d, and M*d by 4-bit digits of M
  logic signed [       AccumWidth-1:0] accum_s5;
  logic signed [DigitProductWidth-1:0] digit_product_s5[NumDigits];

  always_ff @(posedge clk) begin
    accum_s5 <= accum_before_s4 + AccumWidth'(d_s4);
    accum[tag[4].slot] <= accum_before_s4 + AccumWidth'(d_s4);
    for (int i = 0; i < NumDigits; i++) begin
      digit_product_s5[i] <= $signed({1'b0, pole_zero[4].pz_m[i*DigitWidth+:DigitWidth]}) * d_s4;
    end
  end

  // Stage 6: the two halves of M*d and p*2^F
  logic signed [PartialWidth-1:0] partial_low_s6;
  logic signed [PartialWidth-1:0] partial_high_s6;
  logic signed [  TRAP_WIDTH-1:0] scaled_s6;

  always_ff @(posedge clk) begin
    partial_low_s6 <= (PartialWidth'(digit_product_s5[1]) <<< DigitWidth) +
        PartialWidth'(digit_product_s5[0]);
    partial_high_s6 <= (PartialWidth'(digit_product_s5[3]) <<< DigitWidth) +
        PartialWidth'(digit_product_s5[2]);
    scaled_s6 <= TRAP_WIDTH'(accum_s5) <<< pole_zero[5].pz_shift;
  end

  // Stages 7 to 9: s += p*2^F + M*d, modulo 2^40
  //
  // Both 40-bit adds are split into 20-bit halves with the carry registered
  // between them, because a 40-bit adder alone fills the whole clock period. M*d
  // is never summed on its own. Its two halves enter the low half of the step as
  // two rows, so that carry can reach 2, and their high halves are added
  // alongside. The low half of s is kept per channel in stage 8 and the high half
  // in stage 9.
  localparam int unsigned TrapHalf = TRAP_WIDTH / 2;
  localparam int unsigned StepCarryWidth = 2;

  logic [TrapHalf-1:0] trap_low[NUM_SLOTS];
  logic [TrapHalf-1:0] trap_high[NUM_SLOTS];

  logic [TRAP_WIDTH-1:0] low_row_s6;
  logic [TRAP_WIDTH-1:0] high_row_s6;

  assign low_row_s6  = TRAP_WIDTH'(partial_low_s6);
  assign high_row_s6 = TRAP_WIDTH'(partial_high_s6) <<< HalfWidth;

  logic [TrapHalf+StepCarryWidth-1:0] step_low_s7;
  logic [               TrapHalf-1:0] scaled_high_s7;
  logic [               TrapHalf-1:0] product_high_s7;
  logic [               TrapHalf-1:0] trap_low_before_s7;

  always_ff @(posedge clk) begin
    step_low_s7 <= (TrapHalf + StepCarryWidth)'(scaled_s6[TrapHalf-1:0]) +
        (TrapHalf + StepCarryWidth)'(low_row_s6[TrapHalf-1:0]) +
        (TrapHalf + StepCarryWidth)'(high_row_s6[TrapHalf-1:0]);
    scaled_high_s7 <= scaled_s6[TRAP_WIDTH-1:TrapHalf];
    product_high_s7 <= low_row_s6[TRAP_WIDTH-1:TrapHalf] + high_row_s6[TRAP_WIDTH-1:TrapHalf];
    trap_low_before_s7 <= tag[6].restart ? '0 : trap_low[tag[6].slot];
  end

  logic [  TrapHalf:0] trap_low_s8;
  logic [TrapHalf-1:0] step_high_s8;
  logic [TrapHalf-1:0] trap_high_before_s8;

  always_ff @(posedge clk) begin
    trap_low_s8 <= (TrapHalf + 1)'(trap_low_before_s7) + (TrapHalf + 1)'(step_low_s7[TrapHalf-1:0]);
    trap_low[tag[7].slot] <= trap_low_before_s7 + step_low_s7[TrapHalf-1:0];
    step_high_s8 <= scaled_high_s7 + product_high_s7 +
        TrapHalf'(step_low_s7[TrapHalf+:StepCarryWidth]);
    trap_high_before_s8 <= tag[7].restart ? '0 : trap_high[tag[7].slot];
  end

  logic [  TrapHalf-1:0] trap_high_next;
  logic [TRAP_WIDTH-1:0] trap_s9;

  assign trap_high_next = trap_high_before_s8 + step_high_s8 + TrapHalf'(trap_low_s8[TrapHalf]);

  always_ff @(posedge clk) begin
    trap_s9 <= {trap_high_next, trap_low_s8[TrapHalf-1:0]};
    trap_high[tag[8].slot] <= trap_high_next;
  end

  assign shaped = '{
          valid: tag[Latency].valid,
          slot: tag[Latency].slot,
          index: tag[Latency].index,
          fast: filters[Latency].fast,
          fast_sum: filters[Latency].fast_sum,
          fast_shift: tag[Latency].fast_shift,
          trap: trap_s9,
          saturated: tag[Latency].saturated,
          settled: tag[Latency].settled,
          restart: tag[Latency].restart,
          acq: tag[Latency].acq
      };

  // Settings of other lanes and of later units
  logic unused_settings;
  assign unused_settings = ^{cfg, in_cfg};

`ifndef SYNTHESIS
  localparam int AccumLimit = 2 * MAX_RISE * (2 ** (SAMPLE_WIDTH - 1)) - MAX_RISE;

  logic [SLOT_WIDTH+NUM_SLOTS:0] control_inputs;
  logic [SLOT_WIDTH-1:0] next_slot;
  logic last_valid;

  assign control_inputs = {bl_sample.valid, bl_sample.slot, ch_restart};

  always_ff @(posedge clk) begin
    next_slot  <= bl_sample.slot + 1'b1;
    last_valid <= bl_sample.valid;
  end

  a_inputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(control_inputs))
  else $error("hdq_shaper: unknown valid, slot or ch_restart");

  // Slots arrive in order while samples are valid
  a_slot_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      bl_sample.valid && last_valid |-> bl_sample.slot == next_slot)
  else $error("hdq_shaper: slot %0d where %0d was due", bl_sample.slot, next_slot);

  // The shaping settings of a channel change only together with its restart
  typedef struct packed {
    logic [RISE_WIDTH-1:0]     rise;
    logic [FLAT_WIDTH-1:0]     flat;
    logic [PZ_M_WIDTH-1:0]     pz_m;
    logic [PZ_SHIFT_WIDTH-1:0] pz_shift;
    logic [FastShiftWidth-1:0] fast_shift;
    trigger_mode_e             mode;
  } shape_t;

  shape_t [NUM_SLOTS-1:0] shape_now;
  shape_t [NUM_SLOTS-1:0] shape_last;

  always_comb begin
    for (int s = 0; s < NUM_SLOTS; s++) begin
      shape_now[s] = '{
          rise: cfg.ch[LANE*NUM_SLOTS+s].rise,
          flat: cfg.ch[LANE*NUM_SLOTS+s].flat,
          pz_m: cfg.ch[LANE*NUM_SLOTS+s].pz_m,
          pz_shift: cfg.ch[LANE*NUM_SLOTS+s].pz_shift,
          fast_shift: cfg.ch[LANE*NUM_SLOTS+s].fast_shift,
          mode: cfg.ch[LANE*NUM_SLOTS+s].mode
      };
    end
  end

  always_ff @(posedge clk) begin
    shape_last <= shape_now;
  end

  for (genvar s = 0; s < NUM_SLOTS; s++) begin : g_shape_check
    a_settings_with_restart :
    assert property (@(posedge clk) disable iff (!rst_n)
        shape_now[s] != shape_last[s] |-> ch_restart[s])
    else $error("hdq_shaper: settings of slot %0d changed without ch_restart", s);
  end

  a_shape_legal :
  assert property (@(posedge clk) disable iff (!rst_n)
      bl_sample.valid |-> in_cfg.rise >= RISE_WIDTH'(1) && in_cfg.rise <= RISE_WIDTH'(MAX_RISE) &&
      in_cfg.flat <= FLAT_WIDTH'(MAX_FLAT))
  else $error("hdq_shaper: rise %0d or flat %0d out of range", in_cfg.rise, in_cfg.flat);

  // p is a difference of two sums of k samples. A value outside that bound means
  // a tap or the restart went wrong.
  a_accum_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      tag[5].valid |-> int'(accum_s5) >= -AccumLimit && int'(accum_s5) <= AccumLimit)
  else $error("hdq_shaper: p = %0d out of bound", accum_s5);

  a_output_known :
  assert property (@(posedge clk) disable iff (!rst_n) shaped.valid |-> !$isunknown(shaped))
  else $error("hdq_shaper: unknown bits in a valid output");

  c_restart_with_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      bl_sample.valid && ch_restart[bl_sample.slot]);
  c_restart_ahead_of_sample :
  cover property (@(posedge clk) disable iff (!rst_n)
      bl_sample.valid && |(ch_restart & ~(NUM_SLOTS'(1) << bl_sample.slot)));
  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) shaped.valid && shaped.settled);
`endif

endmodule
