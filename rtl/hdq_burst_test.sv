// Significance tests, coincidence, hold-off and freeze, and the result of each pass.
// The sequencer issues one test slot a cycle. A slot forms S and B of one instance for one
// level and range, and E = S - B goes through one pipelined squarer while K2(t) x B goes
// through one pipelined multiplier, both cut into 14-bit digits so that no stage holds more
// than one add of 32 bits. The four slots of a level and range arrive back to back, so the
// coincidence closes on the last one, and the first group that fires writes the record.
module hdq_burst_test
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // The counting, average and enable settings belong to the other units
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_burst_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic           enable,

    // Pass steps
    input  logic                         pass_start,
    input  logic                         test_slot,
    input  logic                         test_group,
    input  logic                         test_valid,
    input  logic [BURST_LEVEL_WIDTH-1:0] test_level,
    input  logic [BURST_RANGE_WIDTH-1:0] test_range,
    input  logic [   INSTANCE_WIDTH-1:0] test_instance,
    input  logic                         result_load,
    output logic                         frozen,
    output logic                         tests_done,

    // Windows, background and state of the pass
    input logic [   NUM_INSTANCES-1:0][BURST_BANDS-1:0][ WINDOW_WIDTH-1:0] window,
    input logic [   NUM_INSTANCES-1:0][BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] latch_previous,
    input logic [BIN_NUMBER_WIDTH-1:0]                                     bin_number,
    input logic [   NUM_INSTANCES-1:0][BURST_BANDS-1:0]                    saturated,
    input logic [   NUM_INSTANCES-1:0]                                     ready,
    input logic [   NUM_INSTANCES-1:0]                                     warming,
    input logic [   NUM_INSTANCES-1:0]                                     restart_pending,

    output hdq_burst_result_t result
);

  localparam int unsigned PairWidth = WINDOW_WIDTH + 1;
  localparam int unsigned LatchPairWidth = AVERAGE_WIDTH + 1;
  localparam int unsigned LatchSumWidth = AVERAGE_WIDTH + BAND_WIDTH;
  localparam int unsigned ExcessWidth = SUM_WIDTH + 1;
  // Digits of the squarer and the multiplier
  localparam int unsigned LowDigit = 14;
  localparam int unsigned HighDigit = SUM_WIDTH - LowDigit;
  localparam int unsigned SquareWidth = 2 * SUM_WIDTH;
  localparam int unsigned CrossWidth = SUM_WIDTH;
  localparam int unsigned CrossShift = LowDigit + 1;
  localparam int unsigned ProductWidth = K2_WIDTH + SUM_WIDTH;
  localparam int unsigned ProductHighWidth = K2_WIDTH + HighDigit;
  localparam int unsigned ProductLowWidth = K2_WIDTH + LowDigit;
  // Bits of E^2 that meet the product once shifted by the four fraction bits of K2. Any
  // higher bit set makes 16 E^2 larger than every product.
  localparam int unsigned SquareLow = ProductWidth - K2_FRACTION;
  localparam int unsigned SquareLowAdd = SquareLow - CrossShift;
  localparam int unsigned SquareTop = SquareWidth - SquareLow;
  localparam int unsigned CrossTop = CrossWidth - SquareLowAdd;
  // The comparison 16 E^2 >= K2 B is a subtraction in two halves
  localparam int unsigned CompareLow = 20;
  localparam int unsigned CompareHigh = ProductWidth - CompareLow;
  localparam int unsigned SinceWidth = TAU_MAX + 1;
  localparam logic [INSTANCE_WIDTH-1:0] InstanceLast = INSTANCE_WIDTH'(NUM_INSTANCES - 1);
  localparam logic [BURST_RANGE_WIDTH-1:0] RangeLast = BURST_RANGE_WIDTH'(BURST_RANGES - 1);
  localparam logic [BURST_LEVEL_WIDTH-1:0] LevelLast = BURST_LEVEL_WIDTH'(BURST_LEVELS - 1);

  // A slot of the sequencer as it moves down the pipeline. A slot of a group that is not tried,
  // or of an instance not in tests, keeps its place with test low.
  typedef struct packed {
    logic                         slot;
    logic                         group;
    logic                         test;
    logic [BURST_LEVEL_WIDTH-1:0] level;
    logic [BURST_RANGE_WIDTH-1:0] range_index;
    logic [INSTANCE_WIDTH-1:0]    instance_index;
  } slot_tag_t;

  slot_tag_t issue_tag;

  assign issue_tag = '{
          slot: test_slot,
          group: test_group,
          test: test_valid,
          level: test_level,
          range_index: test_range,
          instance_index: test_instance
      };

  // Tag pipeline, cleared by a disable
  slot_tag_t pair_tag;
  slot_tag_t sum_tag;
  slot_tag_t scale_tag;
  slot_tag_t excess_tag;
  slot_tag_t part_tag;
  slot_tag_t low_tag;
  slot_tag_t high_tag;
  slot_tag_t verdict_tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_tag    <= '0;
      sum_tag     <= '0;
      scale_tag   <= '0;
      excess_tag  <= '0;
      part_tag    <= '0;
      low_tag     <= '0;
      high_tag    <= '0;
      verdict_tag <= '0;
    end else if (!enable) begin
      pair_tag    <= '0;
      sum_tag     <= '0;
      scale_tag   <= '0;
      excess_tag  <= '0;
      part_tag    <= '0;
      low_tag     <= '0;
      high_tag    <= '0;
      verdict_tag <= '0;
    end else begin
      pair_tag    <= issue_tag;
      sum_tag     <= pair_tag;
      scale_tag   <= sum_tag;
      excess_tag  <= scale_tag;
      part_tag    <= excess_tag;
      low_tag     <= part_tag;
      high_tag    <= low_tag;
      verdict_tag <= high_tag;
    end
  end

  // Range sums in pairs: windows and previous latches of the range's bands
  logic [BURST_BANDS-1:0]                    band_mask;
  logic [BURST_BANDS-1:0][ WINDOW_WIDTH-1:0] band_window;
  logic [BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] band_latch;

  assign band_mask = cfg.ranges[test_range];

  always_comb begin
    for (int band = 0; band < BURST_BANDS; band++) begin
      band_window[band] = band_mask[band] ? window[test_instance][band] : '0;
      band_latch[band]  = band_mask[band] ? latch_previous[test_instance][band] : '0;
    end
  end

  logic [1:0][     PairWidth-1:0] pair_signal;
  logic [1:0][LatchPairWidth-1:0] pair_latch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_signal <= '0;
      pair_latch  <= '0;
    end else begin
      for (int pair = 0; pair < 2; pair++) begin
        pair_signal[pair] <= PairWidth'(band_window[2*pair]) + PairWidth'(band_window[2*pair+1]);
        pair_latch[pair]  <= LatchPairWidth'(band_latch[2*pair]) +
            LatchPairWidth'(band_latch[2*pair+1]);
      end
    end
  end

  // S, and the sum of Lp over the range
  logic [    SUM_WIDTH-1:0] sum_signal;
  logic [LatchSumWidth-1:0] sum_latch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_signal <= '0;
      sum_latch  <= '0;
    end else begin
      sum_signal <= SUM_WIDTH'(pair_signal[0]) + SUM_WIDTH'(pair_signal[1]);
      sum_latch  <= LatchSumWidth'(pair_latch[0]) + LatchSumWidth'(pair_latch[1]);
    end
  end

  // B = (sum << t) >> 16, rounded down, as one right shift by 16 - t
  logic [SUM_WIDTH-1:0] scale_signal;
  logic [SUM_WIDTH-1:0] scale_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scale_signal     <= '0;
      scale_background <= '0;
    end else begin
      scale_signal     <= sum_signal;
      scale_background <= SUM_WIDTH'(sum_latch >> (AVERAGE_FRACTION - 32'(sum_tag.level)));
    end
  end

  // E = S - B, signed, and K2 of the level taken ahead of the multiplier
  logic [ExcessWidth-1:0] excess;
  logic [  SUM_WIDTH-1:0] excess_signal;
  logic [  SUM_WIDTH-1:0] excess_background;
  logic [   K2_WIDTH-1:0] excess_factor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess            <= '0;
      excess_signal     <= '0;
      excess_background <= '0;
      excess_factor     <= '0;
    end else begin
      excess            <= {1'b0, scale_signal} - {1'b0, scale_background};
      excess_signal     <= scale_signal;
      excess_background <= scale_background;
      excess_factor     <= cfg.k2[scale_tag.level];
    end
  end

  // Partial products of E^2 and K2 x B, and E >= MIN_EXCESS. A negative E fails the excess
  // test, so the squarer takes 0 for it.
  logic [SUM_WIDTH-1:0] magnitude;
  logic [HighDigit-1:0] magnitude_high;
  logic [ LowDigit-1:0] magnitude_low;
  logic [HighDigit-1:0] background_high;
  logic [ LowDigit-1:0] background_low;

  assign magnitude = excess[ExcessWidth-1] ? '0 : excess[SUM_WIDTH-1:0];
  assign magnitude_high = magnitude[SUM_WIDTH-1:LowDigit];
  assign magnitude_low = magnitude[LowDigit-1:0];
  assign background_high = excess_background[SUM_WIDTH-1:LowDigit];
  assign background_low = excess_background[LowDigit-1:0];

  logic                        part_excess_ok;
  logic [     2*HighDigit-1:0] part_square_high;
  logic [      CrossWidth-1:0] part_square_cross;
  logic [      2*LowDigit-1:0] part_square_low;
  logic [ProductHighWidth-1:0] part_product_high;
  logic [ ProductLowWidth-1:0] part_product_low;
  logic [       SUM_WIDTH-1:0] part_signal;
  logic [       SUM_WIDTH-1:0] part_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_excess_ok    <= 1'b0;
      part_square_high  <= '0;
      part_square_cross <= '0;
      part_square_low   <= '0;
      part_product_high <= '0;
      part_product_low  <= '0;
      part_signal       <= '0;
      part_background   <= '0;
    end else begin
      part_excess_ok    <= !excess[ExcessWidth-1] && magnitude >= SUM_WIDTH'(cfg.min_excess);
      part_square_high  <= (2 * HighDigit)'(magnitude_high) * (2 * HighDigit)'(magnitude_high);
      part_square_cross <= CrossWidth'(magnitude_high) * CrossWidth'(magnitude_low);
      part_square_low   <= (2 * LowDigit)'(magnitude_low) * (2 * LowDigit)'(magnitude_low);
      part_product_high <= ProductHighWidth'(excess_factor) * ProductHighWidth'(background_high);
      part_product_low  <= ProductLowWidth'(excess_factor) * ProductLowWidth'(background_low);
      part_signal       <= excess_signal;
      part_background   <= excess_background;
    end
  end

  // Low half of E^2 and the whole product. E^2 is {high^2, low^2} plus the cross term
  // twice, that is shifted by one more bit than the low digit.
  logic [SquareWidth-1:0] square_digits;

  assign square_digits = {part_square_high, part_square_low};

  logic                    low_excess_ok;
  logic [  SquareLowAdd:0] low_square_sum;
  logic [  CrossShift-1:0] low_square_bottom;
  logic [   SquareTop-1:0] low_square_top;
  logic [    CrossTop-1:0] low_cross_top;
  logic [ProductWidth-1:0] low_product;
  logic [   SUM_WIDTH-1:0] low_signal;
  logic [   SUM_WIDTH-1:0] low_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_excess_ok     <= 1'b0;
      low_square_sum    <= '0;
      low_square_bottom <= '0;
      low_square_top    <= '0;
      low_cross_top     <= '0;
      low_product       <= '0;
      low_signal        <= '0;
      low_background    <= '0;
    end else begin
      low_excess_ok <= part_excess_ok;
      low_square_sum <= (SquareLowAdd + 1)'(square_digits[SquareLow-1:CrossShift]) +
          (SquareLowAdd + 1)'(part_square_cross[SquareLowAdd-1:0]);
      low_square_bottom <= square_digits[CrossShift-1:0];
      low_square_top <= square_digits[SquareWidth-1:SquareLow];
      low_cross_top <= part_square_cross[CrossWidth-1:SquareLowAdd];
      low_product <= {
        part_product_high + ProductHighWidth'(part_product_low[ProductLowWidth-1:LowDigit]),
        part_product_low[LowDigit-1:0]
      };
      low_signal <= part_signal;
      low_background <= part_background;
    end
  end

  // High half of E^2, and the low half of 16 E^2 - K2 B
  logic [ProductWidth-1:0] scaled_square;

  assign scaled_square = {low_square_sum[SquareLowAdd-1:0], low_square_bottom, K2_FRACTION'(0)};

  logic                   high_excess_ok;
  logic [  SquareTop-1:0] high_square_top;
  logic                   high_borrow;
  logic [CompareHigh-1:0] high_square;
  logic [CompareHigh-1:0] high_product;
  logic [  SUM_WIDTH-1:0] high_signal;
  logic [  SUM_WIDTH-1:0] high_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      high_excess_ok  <= 1'b0;
      high_square_top <= '0;
      high_borrow     <= 1'b0;
      high_square     <= '0;
      high_product    <= '0;
      high_signal     <= '0;
      high_background <= '0;
    end else begin
      high_excess_ok <= low_excess_ok;
      high_square_top <= low_square_top + SquareTop'(low_cross_top) +
          SquareTop'(low_square_sum[SquareLowAdd]);
      high_borrow <= scaled_square[CompareLow-1:0] < low_product[CompareLow-1:0];
      high_square <= scaled_square[ProductWidth-1:CompareLow];
      high_product <= low_product[ProductWidth-1:CompareLow];
      high_signal <= low_signal;
      high_background <= low_background;
    end
  end

  // Verdict: E >= MIN_EXCESS and 16 E^2 >= K2 B
  logic [CompareHigh:0] high_difference;
  logic                 significant;

  assign high_difference = {1'b0, high_square} - {1'b0, high_product} - (CompareHigh + 1)'(high_borrow);
  assign significant = high_square_top != '0 || !high_difference[CompareHigh];

  logic                 verdict_pass;
  logic [SUM_WIDTH-1:0] verdict_signal;
  logic [SUM_WIDTH-1:0] verdict_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pass       <= 1'b0;
      verdict_signal     <= '0;
      verdict_background <= '0;
    end else begin
      verdict_pass       <= high_tag.test && high_excess_ok && significant;
      verdict_signal     <= high_signal;
      verdict_background <= high_background;
    end
  end

  // Coincidence over the four instances of a level and range
  logic [ NUM_INSTANCES-1:0] group_mask;
  logic [ NUM_INSTANCES-1:0] mask_next;
  logic [DETECTOR_WIDTH-1:0] pass_count;
  logic                      group_last;
  logic                      fire;
  logic                      fired;
  logic                      pass_holdoff;

  assign mask_next = (verdict_tag.instance_index == '0 ? '0 : group_mask) |
      (NUM_INSTANCES'(verdict_pass) << verdict_tag.instance_index);
  assign group_last = verdict_tag.slot && verdict_tag.instance_index == InstanceLast;
  assign fire = group_last && verdict_tag.group && !fired && !pass_holdoff &&
      pass_count >= cfg.min_detectors;
  assign tests_done = group_last && verdict_tag.range_index == RangeLast &&
      verdict_tag.level == LevelLast;

  always_comb begin
    pass_count = '0;
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      pass_count = pass_count + DETECTOR_WIDTH'(mask_next[instance_index]);
    end
  end

  // Trigger, hold-off and freeze. The counter of bins since the last trigger stops at all
  // ones, which stands for no trigger since the enable.
  logic [    HOLDOFF_WIDTH-1:0] holdoff_left;
  logic                         freeze;
  logic [       SinceWidth-1:0] since_trigger;
  logic                         retrigger;
  logic [BURST_LEVEL_WIDTH-1:0] trigger_level;
  logic [BURST_RANGE_WIDTH-1:0] trigger_range;
  logic [    NUM_INSTANCES-1:0] trigger_instances;

  assign retrigger = since_trigger <= SinceWidth'(1) << cfg.tau;
  assign frozen = holdoff_left != '0 && freeze;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_mask        <= '0;
      fired             <= 1'b0;
      pass_holdoff      <= 1'b0;
      holdoff_left      <= '0;
      freeze            <= 1'b0;
      since_trigger     <= '1;
      trigger_level     <= '0;
      trigger_range     <= '0;
      trigger_instances <= '0;
    end else if (!enable) begin
      group_mask        <= '0;
      fired             <= 1'b0;
      pass_holdoff      <= 1'b0;
      holdoff_left      <= '0;
      freeze            <= 1'b0;
      since_trigger     <= '1;
      trigger_level     <= '0;
      trigger_range     <= '0;
      trigger_instances <= '0;
    end else if (pass_start) begin
      fired             <= 1'b0;
      pass_holdoff      <= holdoff_left != '0;
      trigger_level     <= '0;
      trigger_range     <= '0;
      trigger_instances <= '0;
      if (holdoff_left != '0) begin
        holdoff_left <= holdoff_left - 1'b1;
      end
      if (since_trigger != '1) begin
        since_trigger <= since_trigger + 1'b1;
      end
    end else begin
      if (verdict_tag.slot) begin
        group_mask <= mask_next;
      end
      if (fire) begin
        fired             <= 1'b1;
        trigger_level     <= verdict_tag.level;
        trigger_range     <= verdict_tag.range_index;
        trigger_instances <= mask_next;
        holdoff_left      <= cfg.holdoff;
        freeze            <= !retrigger;
        since_trigger     <= '0;
      end
    end
  end

  // Record: every group writes S and B of its instances in tests until one fires
  logic [NUM_INSTANCES-1:0][SUM_WIDTH-1:0] record_signal;
  logic [NUM_INSTANCES-1:0][SUM_WIDTH-1:0] record_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_signal     <= '0;
      record_background <= '0;
    end else if (!enable) begin
      record_signal     <= '0;
      record_background <= '0;
    end else if (verdict_tag.slot && !fired) begin
      record_signal[verdict_tag.instance_index]     <= verdict_tag.test ? verdict_signal : '0;
      record_background[verdict_tag.instance_index] <= verdict_tag.test ? verdict_background : '0;
    end
  end

  // Result, shown for one cycle. The trigger number counts the triggers given out, and a
  // disable in the result cycle withholds the result and keeps the number.
  hdq_burst_result_t                          result_reg;
  logic              [BURST_NUMBER_WIDTH-1:0] trigger_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_reg <= '0;
    end else if (!enable) begin
      result_reg.valid <= 1'b0;
    end else if (result_load) begin
      result_reg.valid               <= 1'b1;
      result_reg.number              <= bin_number;
      result_reg.fire                <= fired;
      result_reg.trigger.valid       <= fired;
      result_reg.trigger.number      <= trigger_number;
      result_reg.trigger.level       <= trigger_level;
      result_reg.trigger.range_index <= trigger_range;
      result_reg.trigger.instances   <= trigger_instances;
      result_reg.signal              <= fired ? record_signal : '0;
      result_reg.background          <= fired ? record_background : '0;
      result_reg.ready               <= ready;
      result_reg.warming             <= warming;
      result_reg.restart_pending     <= restart_pending;
      result_reg.frozen              <= frozen;
      result_reg.holdoff             <= holdoff_left != '0;
      result_reg.saturated           <= saturated;
    end else begin
      result_reg.valid <= 1'b0;
    end
  end

  always_comb begin
    result       = result_reg;
    result.valid = result_reg.valid && enable;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_number <= '0;
    end else if (result.valid && result.fire) begin
      trigger_number <= trigger_number + 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  localparam int unsigned SquareDepth = 3;
  localparam int unsigned ProductDepth = 2;
  localparam int unsigned VerdictDepth = 8;

  a_square_carries_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      excess_tag.test |-> ##SquareDepth high_tag.test)
  else $error("hdq_burst_test: a test entered the squarer and did not leave it");

  a_square_carries_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) high_tag.test |-> $past(
      excess_tag.test, SquareDepth
  ))
  else $error("hdq_burst_test: a test left the squarer that did not enter it");

  a_product_carries_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      excess_tag.test |-> ##ProductDepth low_tag.test)
  else $error("hdq_burst_test: a test entered the multiplier and did not leave it");

  a_product_carries_only_issued :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) low_tag.test |-> $past(
      excess_tag.test, ProductDepth
  ))
  else $error("hdq_burst_test: a test left the multiplier that did not enter it");

  a_verdict_of_issue :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      test_slot |-> ##VerdictDepth verdict_tag == $past(
      issue_tag, VerdictDepth
  ))
  else $error("hdq_burst_test: a test slot lost on its way to the verdict");

  a_one_test_a_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) test_valid |-> test_group && test_slot)
  else $error("hdq_burst_test: test outside a tried slot");

  a_no_fire_in_holdoff :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) fire |-> !pass_holdoff)
  else $error("hdq_burst_test: trigger inside a hold-off");

  a_detectors_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> cfg.min_detectors != '0 && 32'(cfg.min_detectors) <= NUM_INSTANCES)
  else $error("hdq_burst_test: MIN_DETECTORS %0d out of range", cfg.min_detectors);

  a_holdoff_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      pass_start |=> holdoff_left == $past(
      holdoff_left
  ) - ($past(
      holdoff_left
  ) != '0))
  else $error("hdq_burst_test: hold-off count wrapped");

  a_since_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      pass_start |=> since_trigger >= $past(
      since_trigger
  ))
  else $error("hdq_burst_test: bins since the last trigger wrapped");

  a_result_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |=> !result.valid)
  else $error("hdq_burst_test: result valid for more than one cycle");

  // Hold-off against the bin numbers of the triggers themselves
  logic                        shadow_fired;
  logic [BIN_NUMBER_WIDTH-1:0] shadow_bin;
  logic [   HOLDOFF_WIDTH-1:0] shadow_holdoff;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_fired   <= 1'b0;
      shadow_bin     <= '0;
      shadow_holdoff <= '0;
    end else if (!enable) begin
      shadow_fired <= 1'b0;
    end else if (fire) begin
      shadow_fired   <= 1'b1;
      shadow_bin     <= bin_number;
      shadow_holdoff <= cfg.holdoff;
    end
  end

  a_holdoff_bins :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      fire && shadow_fired |-> bin_number - shadow_bin > BIN_NUMBER_WIDTH'(shadow_holdoff))
  else
    $error(
        "hdq_burst_test: trigger at bin %0d inside the hold-off of bin %0d", bin_number, shadow_bin
    );
`endif

  if (HighDigit > LowDigit || CompareLow > 32 || CompareHigh > 32 || SquareLowAdd > 32 ||
      SquareTop > 32 || ProductHighWidth > 32) begin : g_digit_check
    $error("hdq_burst_test: digits or halves wider than one 32-bit add");
  end

endmodule
