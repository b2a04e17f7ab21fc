// This unit runs the significance test of one slot a cycle and decides the coincidence,
// hold-off, freeze and result of each pass. A slot forms S and B of one instance for one level
// and range, and E = S - B and K2(t) x B go through one pipelined squarer and multiplier, cut
// into 9-bit digits (6-bit for K2) so that no add in a stage is much wider than 20 bits. The
// one wider add, at the top of E^2, only takes a carry above its low 11 bits. The four slots of
// a level and range arrive back to back, so the coincidence closes on the last one.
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

  // Halves of the range sums and of E = S - B
  localparam int unsigned SignalLow = 13;
  localparam int unsigned SignalHigh = WINDOW_WIDTH - SignalLow;
  localparam int unsigned LatchLow = AVERAGE_WIDTH / 2;
  localparam int unsigned LatchHigh = AVERAGE_WIDTH - LatchLow;
  localparam int unsigned LatchSumWidth = AVERAGE_WIDTH + BAND_WIDTH;
  localparam int unsigned BandPairs = BURST_BANDS / 2;
  localparam int unsigned DifferenceWidth = SUM_WIDTH + 1;
  localparam int unsigned ExcessLow = 14;
  localparam int unsigned ExcessHigh = SUM_WIDTH - ExcessLow;
  // Digits of the squarer, E = a 2^18 + b 2^9 + c, and of the multiplier, with B in the same
  // digits and K2 = k1 2^6 + k0
  localparam int unsigned DigitWidth = 9;
  localparam int unsigned DigitProductWidth = 2 * DigitWidth;
  localparam int unsigned SumDigits = SUM_WIDTH / DigitWidth;
  localparam int unsigned FactorDigits = 2;
  localparam int unsigned FactorDigit = K2_WIDTH / FactorDigits;
  localparam int unsigned FactorPartWidth = FactorDigit + DigitWidth;
  localparam int unsigned FactorProductWidth = K2_WIDTH + DigitWidth;
  localparam int unsigned MergeProductWidth = K2_WIDTH + 2 * DigitWidth;
  localparam int unsigned SquareWidth = 2 * SUM_WIDTH;
  localparam int unsigned ProductWidth = K2_WIDTH + SUM_WIDTH;
  // E^2 = (c^2 + 2bc 2^9) + (b^2 + 2ac) 2^18 + (a^2 2^8 + ab) 2^28
  localparam int unsigned FoldLowWidth = 3 * DigitWidth + 2;
  localparam int unsigned FoldMidWidth = DigitProductWidth + 2;
  localparam int unsigned HighShift = 3 * DigitWidth + 1;
  localparam int unsigned FoldHighWidth = SquareWidth - HighShift;
  localparam int unsigned MergeLowWidth = DigitProductWidth + FoldMidWidth + 1;
  // Bits of E^2 that meet the product once shifted by the four fraction bits of K2. Any
  // higher bit set makes 16 E^2 larger than every product.
  localparam int unsigned SquareLow = ProductWidth - K2_FRACTION;
  // The comparison 16 E^2 >= K2 B is a subtraction in two halves
  localparam int unsigned CompareLow = 18;
  localparam int unsigned CompareHigh = ProductWidth - CompareLow;
  localparam int unsigned SquareSplit = CompareLow - K2_FRACTION;
  localparam int unsigned SinceWidth = TAU_MAX + 1;
  localparam logic [INSTANCE_WIDTH-1:0] InstanceLast = INSTANCE_WIDTH'(NUM_INSTANCES - 1);
  localparam logic [BURST_RANGE_WIDTH-1:0] RangeLast = BURST_RANGE_WIDTH'(BURST_RANGES - 1);
  localparam logic [BURST_LEVEL_WIDTH-1:0] LevelLast = BURST_LEVEL_WIDTH'(BURST_LEVELS - 1);
  localparam int unsigned LevelSlots = 1 << BURST_LEVEL_WIDTH;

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
  localparam int unsigned TotalStage = 3;
  localparam int unsigned ScaleStage = 4;
  localparam int unsigned SquareStage = 10;
  localparam int unsigned VerdictStage = 11;
  localparam int unsigned Stages = VerdictStage;

  slot_tag_t [Stages:1] tag;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag <= '0;
    end else if (!enable) begin
      tag <= '0;
    end else begin
      tag <= {tag[Stages-1:1], issue_tag};
    end
  end

  slot_tag_t verdict_tag;

  assign verdict_tag = tag[VerdictStage];

  // Range sums, low halves of the pairs: windows and previous latches of the range's bands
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

  logic [BandPairs-1:0][SignalLow:0] pair_signal_low;
  logic [BURST_BANDS-1:0][SignalHigh-1:0] pair_signal_high;
  logic [BandPairs-1:0][LatchLow:0] pair_latch_low;
  logic [BURST_BANDS-1:0][LatchHigh-1:0] pair_latch_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pair_signal_low  <= '0;
      pair_signal_high <= '0;
      pair_latch_low   <= '0;
      pair_latch_high  <= '0;
    end else begin
      for (int pair = 0; pair < BandPairs; pair++) begin
        pair_signal_low[pair] <= (SignalLow + 1)'(band_window[2*pair][SignalLow-1:0]) +
            (SignalLow + 1)'(band_window[2*pair+1][SignalLow-1:0]);
        pair_latch_low[pair] <= (LatchLow + 1)'(band_latch[2*pair][LatchLow-1:0]) +
            (LatchLow + 1)'(band_latch[2*pair+1][LatchLow-1:0]);
      end
      for (int band = 0; band < BURST_BANDS; band++) begin
        pair_signal_high[band] <= band_window[band][WINDOW_WIDTH-1:SignalLow];
        pair_latch_high[band]  <= band_latch[band][AVERAGE_WIDTH-1:LatchLow];
      end
    end
  end

  // High halves of the pairs, low half of the total
  logic [BandPairs-1:0][SignalHigh:0] sum_signal_high;
  logic [  SignalLow:0]               sum_signal_low;
  logic [BandPairs-1:0][ LatchHigh:0] sum_latch_high;
  logic [   LatchLow:0]               sum_latch_low;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sum_signal_high <= '0;
      sum_signal_low  <= '0;
      sum_latch_high  <= '0;
      sum_latch_low   <= '0;
    end else begin
      for (int pair = 0; pair < BandPairs; pair++) begin
        sum_signal_high[pair] <= (SignalHigh + 1)'(pair_signal_high[2*pair]) +
            (SignalHigh + 1)'(pair_signal_high[2*pair+1]) +
            (SignalHigh + 1)'(pair_signal_low[pair][SignalLow]);
        sum_latch_high[pair] <= (LatchHigh + 1)'(pair_latch_high[2*pair]) +
            (LatchHigh + 1)'(pair_latch_high[2*pair+1]) +
            (LatchHigh + 1)'(pair_latch_low[pair][LatchLow]);
      end
      sum_signal_low <= (SignalLow + 1)'(pair_signal_low[0][SignalLow-1:0]) +
          (SignalLow + 1)'(pair_signal_low[1][SignalLow-1:0]);
      sum_latch_low <= (LatchLow + 1)'(pair_latch_low[0][LatchLow-1:0]) +
          (LatchLow + 1)'(pair_latch_low[1][LatchLow-1:0]);
    end
  end

  // S, and the sum of Lp over the range
  logic [    SUM_WIDTH-1:0] total_signal;
  logic [LatchSumWidth-1:0] total_latch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      total_signal <= '0;
      total_latch  <= '0;
    end else begin
      total_signal <= {
        (SUM_WIDTH - SignalLow)'(sum_signal_high[0]) + (SUM_WIDTH - SignalLow)'(sum_signal_high[1]) +
            (SUM_WIDTH - SignalLow)'(sum_signal_low[SignalLow]),
        sum_signal_low[SignalLow-1:0]
      };
      total_latch <= {
        (LatchSumWidth - LatchLow)'(sum_latch_high[0]) +
            (LatchSumWidth - LatchLow)'(sum_latch_high[1]) +
            (LatchSumWidth - LatchLow)'(sum_latch_low[LatchLow]),
        sum_latch_low[LatchLow-1:0]
      };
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
      scale_signal <= total_signal;
      scale_background <= SUM_WIDTH'(total_latch >> (AVERAGE_FRACTION - 32'(tag[TotalStage].level)));
    end
  end

  // K2 by level, padded to the range of the level field so that no read passes its end
  logic [LevelSlots-1:0][K2_WIDTH-1:0] k2_table;

  always_comb begin
    k2_table = '0;
    for (int level = 0; level < BURST_LEVELS; level++) begin
      k2_table[level] = cfg.k2[level];
    end
  end

  // E = S - B, low half with its borrow, and K2 of the level taken ahead of the multiplier
  logic [  ExcessLow:0] split_low;
  logic [SUM_WIDTH-1:0] split_signal;
  logic [SUM_WIDTH-1:0] split_background;
  logic [ K2_WIDTH-1:0] split_factor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_low        <= '0;
      split_signal     <= '0;
      split_background <= '0;
      split_factor     <= '0;
    end else begin
      split_low <= {1'b0, scale_signal[ExcessLow-1:0]} - {1'b0, scale_background[ExcessLow-1:0]};
      split_signal <= scale_signal;
      split_background <= scale_background;
      split_factor <= k2_table[tag[ScaleStage].level];
    end
  end

  // E = S - B, signed, and the digits of E for the squarer. The squarer takes the low bits of
  // E without its sign, which is wrong only for a negative E, and that fails the excess test
  // anyway. A mux to zero here would sit on the squarer's slowest path.
  logic [DifferenceWidth-1:0] excess_next;
  logic [     DigitWidth-1:0] digit_high;
  logic [     DigitWidth-1:0] digit_mid;
  logic [     DigitWidth-1:0] digit_low;

  assign excess_next = {
    {1'b0, split_signal[SUM_WIDTH-1:ExcessLow]} - {1'b0, split_background[SUM_WIDTH-1:ExcessLow]} -
        (ExcessHigh + 1)'(split_low[ExcessLow]),
    split_low[ExcessLow-1:0]
  };
  assign {digit_high, digit_mid, digit_low} = excess_next[SUM_WIDTH-1:0];

  // Every digit product gets its own registered copy of its digits, since one register that
  // drives three products misses the cycle on its fan-out. The copies are equal, so the keep
  // stops synthesis from joining them back into one register.
  logic [DifferenceWidth-1:0]                 excess;
  logic [     DigitWidth-1:0]                 high_high_operand;
  logic [     DigitWidth-1:0]                 mid_mid_operand;
  logic [     DigitWidth-1:0]                 low_low_operand;
  logic [                1:0][DigitWidth-1:0] high_mid_operand;
  logic [                1:0][DigitWidth-1:0] high_low_operand;
  logic [                1:0][DigitWidth-1:0] mid_low_operand;

  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess            <= '0;
      high_high_operand <= '0;
      mid_mid_operand   <= '0;
      low_low_operand   <= '0;
      high_mid_operand  <= '0;
      high_low_operand  <= '0;
      mid_low_operand   <= '0;
    end else begin
      excess            <= excess_next;
      high_high_operand <= digit_high;
      mid_mid_operand   <= digit_mid;
      low_low_operand   <= digit_low;
      high_mid_operand  <= {digit_high, digit_mid};
      high_low_operand  <= {digit_high, digit_low};
      mid_low_operand   <= {digit_mid, digit_low};
    end
  end

  // S, B and K2 beside E
  logic [SUM_WIDTH-1:0] excess_signal;
  logic [SUM_WIDTH-1:0] excess_background;
  logic [ K2_WIDTH-1:0] excess_factor;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      excess_signal     <= '0;
      excess_background <= '0;
      excess_factor     <= '0;
    end else begin
      excess_signal     <= split_signal;
      excess_background <= split_background;
      excess_factor     <= split_factor;
    end
  end

  // Digit products of E^2 and K2 x B, and E >= MIN_EXCESS
  logic [   SumDigits-1:0][ DigitWidth-1:0] background_digit;
  logic [FactorDigits-1:0][FactorDigit-1:0] factor_digit;

  always_comb begin
    for (int digit = 0; digit < SumDigits; digit++) begin
      background_digit[digit] = excess_background[digit*DigitWidth+:DigitWidth];
    end
    for (int digit = 0; digit < FactorDigits; digit++) begin
      factor_digit[digit] = excess_factor[digit*FactorDigit+:FactorDigit];
    end
  end

  logic                                                                part_excess_ok;
  logic [DigitProductWidth-1:0]                                        part_high_high;
  logic [DigitProductWidth-1:0]                                        part_mid_mid;
  logic [DigitProductWidth-1:0]                                        part_low_low;
  logic [DigitProductWidth-1:0]                                        part_high_mid;
  logic [DigitProductWidth-1:0]                                        part_high_low;
  logic [DigitProductWidth-1:0]                                        part_mid_low;
  logic [        SumDigits-1:0][FactorDigits-1:0][FactorPartWidth-1:0] part_product;
  logic [        SUM_WIDTH-1:0]                                        part_signal;
  logic [        SUM_WIDTH-1:0]                                        part_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      part_excess_ok  <= 1'b0;
      part_high_high  <= '0;
      part_mid_mid    <= '0;
      part_low_low    <= '0;
      part_high_mid   <= '0;
      part_high_low   <= '0;
      part_mid_low    <= '0;
      part_product    <= '0;
      part_signal     <= '0;
      part_background <= '0;
    end else begin
      part_excess_ok <= !excess[DifferenceWidth-1] &&
          (excess[SUM_WIDTH-1:EXCESS_WIDTH] != '0 || excess[EXCESS_WIDTH-1:0] >= cfg.min_excess);
      part_high_high <= DigitProductWidth'(high_high_operand) *
          DigitProductWidth'(high_high_operand);
      part_mid_mid <= DigitProductWidth'(mid_mid_operand) * DigitProductWidth'(mid_mid_operand);
      part_low_low <= DigitProductWidth'(low_low_operand) * DigitProductWidth'(low_low_operand);
      part_high_mid <= DigitProductWidth'(high_mid_operand[1]) *
          DigitProductWidth'(high_mid_operand[0]);
      part_high_low <= DigitProductWidth'(high_low_operand[1]) *
          DigitProductWidth'(high_low_operand[0]);
      part_mid_low <= DigitProductWidth'(mid_low_operand[1]) *
          DigitProductWidth'(mid_low_operand[0]);
      for (int digit = 0; digit < SumDigits; digit++) begin
        for (int factor = 0; factor < FactorDigits; factor++) begin
          part_product[digit][factor] <= FactorPartWidth'(factor_digit[factor]) *
              FactorPartWidth'(background_digit[digit]);
        end
      end
      part_signal <= excess_signal;
      part_background <= excess_background;
    end
  end

  // Fold the digit products into three terms of E^2, and K2 times each digit of B
  logic                                             fold_excess_ok;
  logic [ FoldLowWidth-1:0]                         fold_square_low;
  logic [ FoldMidWidth-1:0]                         fold_square_mid;
  logic [FoldHighWidth-1:0]                         fold_square_high;
  logic [    SumDigits-1:0][FactorProductWidth-1:0] fold_product;
  logic [    SUM_WIDTH-1:0]                         fold_signal;
  logic [    SUM_WIDTH-1:0]                         fold_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fold_excess_ok   <= 1'b0;
      fold_square_low  <= '0;
      fold_square_mid  <= '0;
      fold_square_high <= '0;
      fold_product     <= '0;
      fold_signal      <= '0;
      fold_background  <= '0;
    end else begin
      fold_excess_ok <= part_excess_ok;
      fold_square_low <= FoldLowWidth'(part_low_low) +
          (FoldLowWidth'(part_mid_low) << (DigitWidth + 1));
      fold_square_mid <= FoldMidWidth'(part_mid_mid) + (FoldMidWidth'(part_high_low) << 1);
      fold_square_high <= (FoldHighWidth'(part_high_high) << (DigitWidth - 1)) +
          FoldHighWidth'(part_high_mid);
      for (int digit = 0; digit < SumDigits; digit++) begin
        fold_product[digit] <= FactorProductWidth'(part_product[digit][0]) +
            (FactorProductWidth'(part_product[digit][1]) << FactorDigit);
      end
      fold_signal <= part_signal;
      fold_background <= part_background;
    end
  end

  // Merge the low and middle terms of E^2, and the low two digits of the product
  logic                          merge_excess_ok;
  logic [     MergeLowWidth-1:0] merge_square_low;
  logic [     FoldHighWidth-1:0] merge_square_high;
  logic [ MergeProductWidth-1:0] merge_product_low;
  logic [FactorProductWidth-1:0] merge_product_high;
  logic [         SUM_WIDTH-1:0] merge_signal;
  logic [         SUM_WIDTH-1:0] merge_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merge_excess_ok    <= 1'b0;
      merge_square_low   <= '0;
      merge_square_high  <= '0;
      merge_product_low  <= '0;
      merge_product_high <= '0;
      merge_signal       <= '0;
      merge_background   <= '0;
    end else begin
      merge_excess_ok <= fold_excess_ok;
      merge_square_low <= MergeLowWidth'(fold_square_low) +
          (MergeLowWidth'(fold_square_mid) << DigitProductWidth);
      merge_square_high <= fold_square_high;
      merge_product_low <= MergeProductWidth'(fold_product[0]) +
          (MergeProductWidth'(fold_product[1]) << DigitWidth);
      merge_product_high <= fold_product[SumDigits-1];
      merge_signal <= fold_signal;
      merge_background <= fold_background;
    end
  end

  // Upper bits of E^2, the whole product, and the borrow of the low half of 16 E^2 - K2 B.
  // The lowest bits of E^2 only feed the borrow.
  logic                             square_excess_ok;
  logic [        FoldHighWidth-1:0] square_upper;
  logic [HighShift-SquareSplit-1:0] square_lower;
  logic                             square_borrow;
  logic [          CompareHigh-1:0] square_product;
  logic [            SUM_WIDTH-1:0] square_signal;
  logic [            SUM_WIDTH-1:0] square_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      square_excess_ok  <= 1'b0;
      square_upper      <= '0;
      square_lower      <= '0;
      square_borrow     <= 1'b0;
      square_product    <= '0;
      square_signal     <= '0;
      square_background <= '0;
    end else begin
      square_excess_ok <= merge_excess_ok;
      square_upper <= FoldHighWidth'(merge_square_low[MergeLowWidth-1:HighShift]) +
          merge_square_high;
      square_lower <= merge_square_low[HighShift-1:SquareSplit];
      square_borrow <= {merge_square_low[SquareSplit-1:0], K2_FRACTION'(0)} <
          merge_product_low[CompareLow-1:0];
      square_product <= CompareHigh'(merge_product_low[MergeProductWidth-1:CompareLow]) +
          (CompareHigh'(merge_product_high) << (2 * DigitWidth - CompareLow));
      square_signal <= merge_signal;
      square_background <= merge_background;
    end
  end

  // Verdict: E >= MIN_EXCESS and 16 E^2 >= K2 B
  logic [CompareHigh-1:0] square_middle;
  logic [  CompareHigh:0] high_difference;
  logic                   significant;

  assign square_middle = {square_upper[SquareLow-HighShift-1:0], square_lower};
  assign high_difference = {1'b0, square_middle} - {1'b0, square_product} -
      (CompareHigh + 1)'(square_borrow);
  assign significant = square_upper[FoldHighWidth-1:SquareLow-HighShift] != '0 ||
      !high_difference[CompareHigh];

  logic                 verdict_pass;
  logic [SUM_WIDTH-1:0] verdict_signal;
  logic [SUM_WIDTH-1:0] verdict_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict_pass       <= 1'b0;
      verdict_signal     <= '0;
      verdict_background <= '0;
    end else begin
      verdict_pass       <= tag[SquareStage].test && square_excess_ok && significant;
      verdict_signal     <= square_signal;
      verdict_background <= square_background;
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

  // Result, shown for one cycle ahead of the result cycle. The trigger number counts the
  // triggers given out, and a disable that takes effect in the cycle before the result cycle
  // withholds the result and keeps the number.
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
  a_detectors_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable |-> cfg.min_detectors != '0 && 32'(cfg.min_detectors) <= NUM_INSTANCES)
  else $error("hdq_burst_test: MIN_DETECTORS %0d out of range", cfg.min_detectors);

  a_result_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |=> !result.valid)
  else $error("hdq_burst_test: result valid for more than one cycle");

  // Reference test of every slot, in full width from the windows, latches and settings of its
  // issue cycle, carried down beside the tag
  localparam int unsigned ReferenceWidth = 64;

  typedef struct packed {
    logic [ReferenceWidth-1:0] signal;
    logic [ReferenceWidth-1:0] background;
    logic [K2_WIDTH-1:0]       factor;
    logic [EXCESS_WIDTH-1:0]   min_excess;
  } reference_t;

  reference_t            reference_issue;
  reference_t [Stages:1] reference_stage;
  reference_t            verdict_reference;

  always_comb begin
    logic [ReferenceWidth-1:0] latch_sum;
    reference_issue = '0;
    latch_sum = '0;
    for (int band = 0; band < BURST_BANDS; band++) begin
      if (cfg.ranges[test_range][band]) begin
        reference_issue.signal += ReferenceWidth'(window[test_instance][band]);
        latch_sum += ReferenceWidth'(latch_previous[test_instance][band]);
      end
    end
    reference_issue.background = (latch_sum << test_level) >> AVERAGE_FRACTION;
    if (32'(test_level) < BURST_LEVELS) begin
      reference_issue.factor = cfg.k2[test_level];
    end
    reference_issue.min_excess = cfg.min_excess;
  end

  always_ff @(posedge clk) begin
    reference_stage <= {reference_stage[Stages-1:1], reference_issue};
  end

  assign verdict_reference = reference_stage[VerdictStage];

  // E^2 and K2 B as the squarer and the multiplier give them. A negative E is left out, as
  // the squarer takes its low bits and the excess test fails it anyway.
  longint                    square_excess;
  logic   [ SquareWidth-1:0] square_expected;
  logic   [ProductWidth-1:0] product_expected;

  always_comb begin
    square_excess = longint'(reference_stage[SquareStage].signal) -
        longint'(reference_stage[SquareStage].background);
    square_expected = SquareWidth'(square_excess * square_excess);
    product_expected = ProductWidth'(longint'(reference_stage[SquareStage].factor) *
                                     longint'(reference_stage[SquareStage].background));
  end

  a_square_value :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      tag[SquareStage].test && square_excess >= 0 |->
      square_upper == square_expected[SquareWidth-1:HighShift] &&
      square_lower == square_expected[HighShift-1:SquareSplit] &&
      square_product == product_expected[ProductWidth-1:CompareLow] &&
      square_borrow == ({square_expected[SquareSplit-1:0], K2_FRACTION'(0)} <
                        product_expected[CompareLow-1:0]))
  else $error("hdq_burst_test: E^2 or K2 B wrong for E %0d", $sampled(square_excess));

  // E >= MIN_EXCESS and 16 E^2 >= K2 B in signed 64-bit arithmetic
  longint reference_excess;
  longint reference_square;
  longint reference_product;
  logic   reference_pass;

  always_comb begin
    reference_excess = longint'(verdict_reference.signal) - longint'(verdict_reference.background);
    reference_square = (longint'(1) << K2_FRACTION) * reference_excess * reference_excess;
    reference_product = longint'(verdict_reference.factor) * longint'(verdict_reference.background);
    reference_pass = verdict_tag.test && reference_excess >= longint'(verdict_reference.min_excess) &&
        reference_square >= reference_product;
  end

  a_verdict :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      verdict_tag.slot |-> verdict_pass == reference_pass)
  else $error("hdq_burst_test: verdict wrong for E %0d", $sampled(reference_excess));

  a_verdict_values :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      verdict_tag.test |-> ReferenceWidth'(verdict_signal) == verdict_reference.signal &&
      ReferenceWidth'(verdict_background) == verdict_reference.background)
  else $error("hdq_burst_test: S or B wrong at the verdict");

  // The record takes S and B of an instance in tests, and 0 for one that is not
  logic                      record_written;
  logic [INSTANCE_WIDTH-1:0] record_instance;
  logic [     SUM_WIDTH-1:0] record_expected_signal;
  logic [     SUM_WIDTH-1:0] record_expected_background;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_written             <= 1'b0;
      record_instance            <= '0;
      record_expected_signal     <= '0;
      record_expected_background <= '0;
    end else begin
      record_written <= enable && verdict_tag.slot && !fired;
      record_instance <= verdict_tag.instance_index;
      record_expected_signal <= verdict_tag.test ? SUM_WIDTH'(verdict_reference.signal) : '0;
      record_expected_background <= verdict_tag.test ? SUM_WIDTH'(verdict_reference.background) : '0;
    end
  end

  a_record_values :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      record_written |-> record_signal[record_instance] == record_expected_signal &&
      record_background[record_instance] == record_expected_background)
  else $error("hdq_burst_test: record of instance %0d wrong", $sampled(record_instance));

  // Hold-off and bins since the last trigger against the bin numbers of the triggers themselves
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

  // In the pass of bin m after a trigger at bin n, HOLDOFF - (m - n) bins of hold-off are left
  // and m - n bins have passed, the latter stopping at all ones
  localparam logic [SinceWidth-1:0] SinceLast = '1;

  logic [BIN_NUMBER_WIDTH-1:0] shadow_gap;
  logic [   HOLDOFF_WIDTH-1:0] holdoff_expected;
  logic [      SinceWidth-1:0] since_expected;

  assign shadow_gap = bin_number - shadow_bin;

  always_comb begin
    holdoff_expected = '0;
    since_expected   = SinceLast;
    if (shadow_fired) begin
      if (shadow_gap < BIN_NUMBER_WIDTH'(shadow_holdoff)) begin
        holdoff_expected = shadow_holdoff - HOLDOFF_WIDTH'(shadow_gap);
      end
      if (shadow_gap < BIN_NUMBER_WIDTH'(SinceLast)) begin
        since_expected = SinceWidth'(shadow_gap);
      end
    end
  end

  a_holdoff_left :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      pass_start |=> holdoff_left == holdoff_expected)
  else
    $error(
        "hdq_burst_test: %0d hold-off bins left at bin %0d, %0d expected",
        holdoff_left,
        bin_number,
        holdoff_expected
    );

  a_since_trigger :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      pass_start |=> since_trigger == since_expected)
  else
    $error(
        "hdq_burst_test: %0d bins since the last trigger at bin %0d, %0d expected",
        since_trigger,
        bin_number,
        since_expected
    );

  // A trigger freezes when no trigger came in the 2^TAU bins before its own
  logic freeze_expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      freeze_expected <= 1'b0;
    end else if (!enable) begin
      freeze_expected <= 1'b0;
    end else if (fire) begin
      freeze_expected <= !shadow_fired ||
          bin_number - shadow_bin > (BIN_NUMBER_WIDTH'(1) << cfg.tau);
    end
  end

  a_freeze :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) freeze == freeze_expected)
  else $error("hdq_burst_test: freeze wrong after the trigger at bin %0d", $sampled(shadow_bin));

  // Coincidence from the reference verdicts. The passing instances of a group are counted
  // apart from the mask, and the first group of a pass outside a hold-off that reaches
  // MIN_DETECTORS fires.
  logic                      reference_held;
  logic [DETECTOR_WIDTH-1:0] reference_count;
  logic [ NUM_INSTANCES-1:0] reference_mask;
  logic                      reference_fired;
  logic [ NUM_INSTANCES-1:0] reference_trigger;
  logic [DETECTOR_WIDTH-1:0] count_expected;
  logic [ NUM_INSTANCES-1:0] mask_expected;
  logic                      fire_expected;

  assign reference_held = shadow_fired && shadow_gap <= BIN_NUMBER_WIDTH'(shadow_holdoff);

  always_comb begin
    count_expected = reference_count + DETECTOR_WIDTH'(reference_pass);
    mask_expected = reference_mask;
    mask_expected[verdict_tag.instance_index] = reference_pass;
    fire_expected = verdict_tag.slot && verdict_tag.instance_index == InstanceLast &&
        !reference_held && !reference_fired && count_expected >= cfg.min_detectors;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reference_count   <= '0;
      reference_mask    <= '0;
      reference_fired   <= 1'b0;
      reference_trigger <= '0;
    end else if (!enable) begin
      reference_count   <= '0;
      reference_mask    <= '0;
      reference_fired   <= 1'b0;
      reference_trigger <= '0;
    end else if (pass_start) begin
      reference_fired   <= 1'b0;
      reference_trigger <= '0;
    end else if (verdict_tag.slot) begin
      if (verdict_tag.instance_index == InstanceLast) begin
        reference_count <= '0;
        reference_mask  <= '0;
      end else begin
        reference_count <= count_expected;
        reference_mask  <= mask_expected;
      end
      if (fire_expected) begin
        reference_fired   <= 1'b1;
        reference_trigger <= mask_expected;
      end
    end
  end

  a_fire :
  assert property (@(posedge clk) disable iff (!rst_n || !enable) fire == fire_expected)
  else $error("hdq_burst_test: fire wrong with %0d instances passing", $sampled(count_expected));

  a_trigger_instances :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      trigger_instances == reference_trigger)
  else $error("hdq_burst_test: trigger instances %b wrong", $sampled(trigger_instances));
`endif

  if (BandPairs != 2 || BURST_BANDS != 2 * BandPairs || SumDigits != 3 ||
      SUM_WIDTH != SumDigits * DigitWidth || K2_WIDTH != FactorDigits * FactorDigit ||
      CompareHigh > 24 ||
      SquareLow <= HighShift || SquareSplit >= HighShift || EXCESS_WIDTH >= SUM_WIDTH ||
      2 * DigitWidth < CompareLow) begin : g_digit_check
    $error("hdq_burst_test: digits or halves do not fit S, B, K2 and the comparison");
  end

endmodule
