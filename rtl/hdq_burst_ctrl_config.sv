// Shadow, pending and active settings of the burst trigger, every word in three copies.
// Register writes land in the shadow set. COMMIT copies it into the pending set, which
// becomes the active set at the edge that starts the next boundary cycle, or at once while
// the block is disabled. A scrubber rewrites one word of one set a cycle with its vote, and
// three unused word places of the shadow set scrub CTRL.ENABLE, IRQ_MASK and the
// commit-pending flag, which are held in three copies as well.
module hdq_burst_ctrl_config
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register lookup in the first access cycle
    input  logic [  APB_ADDR_WIDTH-1:0] lookup_addr,
    input  logic [  APB_DATA_WIDTH-1:0] lookup_wdata,
    input  logic [APB_DATA_WIDTH/8-1:0] lookup_strb,
    output logic                        lookup_hit,
    output logic [  APB_DATA_WIDTH-1:0] lookup_rdata,
    output logic                        lookup_legal,
    output logic                        commit_legal,

    // Register write and commit at the end of the access phase
    input logic                        write_valid,
    input logic [  APB_ADDR_WIDTH-1:0] write_addr,
    input logic [  APB_DATA_WIDTH-1:0] write_data,
    input logic [APB_DATA_WIDTH/8-1:0] write_strb,
    input logic                        commit,

    input logic enable,
    input logic enable_next,
    input logic boundary_next,

    // Scrub of the registers that the register file holds in three copies
    output logic scrub_enable,
    input  logic enable_corrected,
    output logic scrub_irq_mask,
    input  logic irq_mask_corrected,

    output hdq_burst_cfg_t cfg,
    output logic           commit_pending,
    output logic           commit_restart,
    output logic           corrected
);

  localparam int unsigned SettingWords = 32;
  localparam int unsigned IndexWidth = $clog2(SettingWords);
  localparam int unsigned Sets = 3;
  localparam int unsigned ScrubPlaces = Sets * SettingWords;
  localparam logic [APB_ADDR_WIDTH-IndexWidth-3:0] SettingRegion =
      BREG_BIN_CYCLES[APB_ADDR_WIDTH-1:IndexWidth+2];

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // Only the word index parameters below call this, so it never runs in simulation
  /* verilator coverage_off */
  function automatic int unsigned setting_index(input logic [APB_ADDR_WIDTH-1:0] addr);
    return (int'(addr) - int'(BREG_BIN_CYCLES)) >> 2;
  endfunction
  /* verilator coverage_on */

  // Word index of each shadowed register
  localparam int unsigned BinCyclesWord = setting_index(BREG_BIN_CYCLES);
  localparam int unsigned BandsWord = setting_index(BREG_BANDS);
  localparam int unsigned ChMaskWord = setting_index(BREG_CH_MASK_BASE);
  localparam int unsigned ChMaskWords = NUM_INSTANCES / 2;
  localparam int unsigned CountingWord = setting_index(BREG_COUNTING);
  localparam int unsigned AverageWord = setting_index(BREG_AVERAGE);
  localparam int unsigned TestsWord = setting_index(BREG_TESTS);
  localparam int unsigned RangesWord = setting_index(BREG_RANGES);
  localparam int unsigned MinExcessWord = setting_index(BREG_MIN_EXCESS);
  localparam int unsigned HoldoffWord = setting_index(BREG_HOLDOFF);
  localparam int unsigned K2Word = setting_index(BREG_K2_BASE);

  // The history settings are the first words, up to AVERAGE
  localparam int unsigned HistoryWords = AverageWord + 1;

  // Shadow word places with no register, which scrub the other triplicated flops
  localparam int unsigned PlaceEnable = HoldoffWord + 1;
  localparam int unsigned PlaceIrqMask = HoldoffWord + 2;
  localparam int unsigned PlacePending = HoldoffWord + 3;

  // Register layouts
  typedef struct packed {
    logic [2:0]                reserved_high;
    logic [SPEC_BIN_WIDTH-1:0] edge3;
    logic                      reserved_2;
    logic [SPEC_BIN_WIDTH-1:0] edge2;
    logic                      reserved_1;
    logic [SPEC_BIN_WIDTH-1:0] edge1;
  } bands_reg_t;

  typedef struct packed {
    logic [19:0]            reserved_high;
    logic [LATCH_WIDTH-1:0] latch;
    logic [3:0]             reserved_low;
    logic [TAU_WIDTH-1:0]   tau;
  } average_reg_t;

  typedef struct packed {
    logic                      reserved_3;
    logic [DETECTOR_WIDTH-1:0] min_detectors;
    logic [NUM_INSTANCES-1:0]  inst_en;
    logic [3:0]                reserved_2;
    logic [BURST_RANGES-1:0]   range_en;
    logic [5:0]                reserved_1;
    logic [BURST_LEVELS-1:0]   level_en;
  } tests_reg_t;

  // The register layouts carry reserved bits that no setting reads
  /* verilator lint_off UNUSEDSIGNAL */

  // Writable bits of each word
  function automatic word_t setting_mask(input int unsigned index);
    word_t mask;
    case (index)
      BinCyclesWord: mask = word_t'({BIN_CYCLES_WIDTH{1'b1}});
      BandsWord: mask = bands_reg_t'{edge1: '1, edge2: '1, edge3: '1, default: '0};
      CountingWord: mask = word_t'(1'b1);
      AverageWord: mask = average_reg_t'{latch: '1, tau: '1, default: '0};
      TestsWord:
      mask = tests_reg_t'{
          min_detectors: '1,
          inst_en: '1,
          range_en: '1,
          level_en: '1,
          default: '0
      };
      RangesWord: mask = word_t'({BURST_RANGES * BURST_BANDS{1'b1}});
      MinExcessWord: mask = word_t'({EXCESS_WIDTH{1'b1}});
      HoldoffWord: mask = word_t'({HOLDOFF_WIDTH{1'b1}});
      default: begin
        if (index >= ChMaskWord && index < ChMaskWord + ChMaskWords) begin
          mask = '1;
        end else if (index >= K2Word && index < K2Word + BURST_LEVELS) begin
          mask = word_t'({K2_WIDTH{1'b1}});
        end else begin
          mask = '0;
        end
      end
    endcase
    return mask;
  endfunction

  // Reset values, taken from the package's reset settings
  function automatic word_t setting_reset(input int unsigned index);
    word_t value;
    case (index)
      BinCyclesWord: value = word_t'(BURST_CFG_RESET.bin_cycles);
      BandsWord:
      value = bands_reg_t'{
          edge1: BURST_CFG_RESET.edges[0],
          edge2: BURST_CFG_RESET.edges[1],
          edge3: BURST_CFG_RESET.edges[2],
          default: '0
      };
      CountingWord: value = word_t'(BURST_CFG_RESET.exclude_veto);
      AverageWord:
      value = average_reg_t'{
          latch: BURST_CFG_RESET.latch,
          tau: BURST_CFG_RESET.tau,
          default: '0
      };
      TestsWord:
      value = tests_reg_t'{
          min_detectors: BURST_CFG_RESET.min_detectors,
          inst_en: BURST_CFG_RESET.inst_en,
          range_en: BURST_CFG_RESET.range_en,
          level_en: BURST_CFG_RESET.level_en,
          default: '0
      };
      RangesWord: value = word_t'(BURST_CFG_RESET.ranges);
      MinExcessWord: value = word_t'(BURST_CFG_RESET.min_excess);
      HoldoffWord: value = word_t'(BURST_CFG_RESET.holdoff);
      default: begin
        if (index >= ChMaskWord && index < ChMaskWord + ChMaskWords) begin
          value = BURST_CFG_RESET.ch_mask[2*(index-ChMaskWord)+:2];
        end else if (index >= K2Word && index < K2Word + BURST_LEVELS) begin
          value = word_t'(BURST_CFG_RESET.k2[index-K2Word]);
        end else begin
          value = '0;
        end
      end
    endcase
    return value;
  endfunction

  // Legal field values of a whole register word
  function automatic logic setting_legal(input int unsigned index, input word_t value);
    average_reg_t average;
    tests_reg_t   tests;
    logic         legal;
    average = average_reg_t'(value);
    tests   = tests_reg_t'(value);
    case (index)
      BinCyclesWord:
      legal = value[BIN_CYCLES_WIDTH-1:0] >= BIN_CYCLES_WIDTH'(BIN_CYCLES_MIN) &&
          value[BIN_CYCLES_WIDTH-1:0] <= BIN_CYCLES_WIDTH'(BIN_CYCLES_MAX);
      AverageWord:
      legal = average.tau <= TAU_WIDTH'(TAU_MAX) && average.latch <= LATCH_WIDTH'(LATCH_MAX);
      TestsWord:
      legal = tests.min_detectors != '0 && tests.min_detectors <= DETECTOR_WIDTH'(NUM_INSTANCES);
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

  // Register words to settings
  function automatic hdq_burst_cfg_t compose(input word_t [SettingWords-1:0] words);
    hdq_burst_cfg_t settings;
    bands_reg_t     bands;
    average_reg_t   average;
    tests_reg_t     tests;
    bands               = bands_reg_t'(words[BandsWord]);
    average             = average_reg_t'(words[AverageWord]);
    tests               = tests_reg_t'(words[TestsWord]);

    settings.bin_cycles = words[BinCyclesWord][BIN_CYCLES_WIDTH-1:0];
    settings.edges      = {bands.edge3, bands.edge2, bands.edge1};
    for (int word = 0; word < ChMaskWords; word++) begin
      settings.ch_mask[2*word+:2] = words[ChMaskWord+word];
    end
    settings.exclude_veto  = words[CountingWord][0];
    settings.tau           = average.tau;
    settings.latch         = average.latch;
    settings.level_en      = tests.level_en;
    settings.range_en      = tests.range_en;
    settings.inst_en       = tests.inst_en;
    settings.min_detectors = tests.min_detectors;
    settings.ranges        = words[RangesWord][BURST_RANGES*BURST_BANDS-1:0];
    settings.min_excess    = words[MinExcessWord][EXCESS_WIDTH-1:0];
    settings.holdoff       = words[HoldoffWord][HOLDOFF_WIDTH-1:0];
    for (int level = 0; level < BURST_LEVELS; level++) begin
      settings.k2[level] = words[K2Word+level][K2_WIDTH-1:0];
    end
    return settings;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Voted words of the three sets
  word_t [SettingWords-1:0] shadow;
  word_t [SettingWords-1:0] pending;
  word_t [SettingWords-1:0] active;

  // Register lookup
  logic                     lookup_region;
  logic  [  IndexWidth-1:0] lookup_index;
  logic                     bin_cycles_ok;
  logic                     average_ok;
  logic                     tests_ok;

  assign lookup_region = lookup_addr[APB_ADDR_WIDTH-1:IndexWidth+2] == SettingRegion &&
      lookup_addr[1:0] == 2'b00;
  assign lookup_index = lookup_addr[2+:IndexWidth];
  assign lookup_hit = lookup_region && setting_mask(int'(lookup_index)) != '0;
  assign lookup_rdata = lookup_region ? shadow[lookup_index] : '0;

  // The checked words are judged on their own and picked afterwards, which keeps the
  // range compares beside the address decode
  assign bin_cycles_ok = setting_legal(
      BinCyclesWord, merge_bytes(shadow[BinCyclesWord], lookup_wdata, lookup_strb)
  );
  assign average_ok = setting_legal(
      AverageWord, merge_bytes(shadow[AverageWord], lookup_wdata, lookup_strb)
  );
  assign tests_ok = setting_legal(
      TestsWord, merge_bytes(shadow[TestsWord], lookup_wdata, lookup_strb)
  );

  always_comb begin
    case (int'(lookup_index))
      BinCyclesWord: lookup_legal = bin_cycles_ok;
      AverageWord: lookup_legal = average_ok;
      TestsWord: lookup_legal = tests_ok;
      default: lookup_legal = 1'b1;
    endcase
  end

  // LATCH rule on the shadow set
  // Only LATCH and LEVEL_EN of these two words are read
  /* verilator lint_off UNUSEDSIGNAL */
  average_reg_t shadow_average;
  tests_reg_t   shadow_tests;
  /* verilator lint_on UNUSEDSIGNAL */

  assign shadow_average = average_reg_t'(shadow[AverageWord]);
  assign shadow_tests   = tests_reg_t'(shadow[TestsWord]);

  always_comb begin
    commit_legal = 1'b1;
    for (int level = 0; level < BURST_LEVELS; level++) begin
      if (shadow_tests.level_en[level] && LATCH_WIDTH'(level) > shadow_average.latch) begin
        commit_legal = 1'b0;
      end
    end
  end

  // Scrub order: shadow, pending, then active, every word place of a set in turn
  logic [Sets-1:0][SettingWords-1:0] scrub_select;
  logic [Sets-1:0][SettingWords-1:0] scrub_corrected;
  logic [Sets-1:0][SettingWords-1:0] place_corrected;
  logic                              pending_corrected;

  always_comb begin
    place_corrected                  = scrub_corrected;
    place_corrected[0][PlaceEnable]  = enable_corrected;
    place_corrected[0][PlaceIrqMask] = irq_mask_corrected;
    place_corrected[0][PlacePending] = pending_corrected;
  end

  hdq_ctrl_scrub #(
      .WORDS(ScrubPlaces)
  ) u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .select        (scrub_select),
      .word_corrected(place_corrected),
      .corrected     (corrected)
  );

  assign scrub_enable   = scrub_select[0][PlaceEnable];
  assign scrub_irq_mask = scrub_select[0][PlaceIrqMask];

  // Commit and apply
  //
  // A COMMIT in the cycle before a boundary cycle replaces the pending set, so the old
  // one is not applied there and the new one waits for the next boundary.
  logic write_hit;
  logic apply;
  logic active_load;
  logic history_changes;

  assign write_hit = write_valid && write_addr[APB_ADDR_WIDTH-1:IndexWidth+2] == SettingRegion &&
      write_addr[1:0] == 2'b00;
  assign apply = commit_pending && !commit && (boundary_next || !enable_next);
  assign active_load = apply || (commit && !enable);
  assign history_changes = pending[HistoryWords-1:0] != active[HistoryWords-1:0];

  // An apply never falls in a COMMIT cycle, so every load takes commit as the new flag
  hdq_ctrl_tmr #(
      .WIDTH(1)
  ) u_commit_pending (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      ((commit && enable) || apply),
      .load_value(commit),
      .scrub     (scrub_select[0][PlacePending]),
      .value     (commit_pending),
      .corrected (pending_corrected)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      commit_restart <= 1'b0;
    end else begin
      commit_restart <= apply && boundary_next && enable_next && history_changes;
    end
  end

  // Three sets of words
  for (genvar index = 0; index < SettingWords; index++) begin : g_word
    if (setting_mask(index) != '0) begin : g_stored
      hdq_ctrl_tmr #(
          .WIDTH      (APB_DATA_WIDTH),
          .MASK       (setting_mask(index)),
          .RESET_VALUE(setting_reset(index))
      ) u_shadow (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (write_hit && write_addr[2+:IndexWidth] == IndexWidth'(index)),
          .load_value(merge_bytes(shadow[index], write_data, write_strb)),
          .scrub     (scrub_select[0][index]),
          .value     (shadow[index]),
          .corrected (scrub_corrected[0][index])
      );

      hdq_ctrl_tmr #(
          .WIDTH      (APB_DATA_WIDTH),
          .MASK       (setting_mask(index)),
          .RESET_VALUE(setting_reset(index))
      ) u_pending (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (commit),
          .load_value(shadow[index]),
          .scrub     (scrub_select[1][index]),
          .value     (pending[index]),
          .corrected (scrub_corrected[1][index])
      );

      hdq_ctrl_tmr #(
          .WIDTH      (APB_DATA_WIDTH),
          .MASK       (setting_mask(index)),
          .RESET_VALUE(setting_reset(index))
      ) u_active (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (active_load),
          .load_value(commit ? shadow[index] : pending[index]),
          .scrub     (scrub_select[2][index]),
          .value     (active[index]),
          .corrected (scrub_corrected[2][index])
      );
    end else begin : g_hole
      assign shadow[index]             = '0;
      assign pending[index]            = '0;
      assign active[index]             = '0;
      assign scrub_corrected[0][index] = 1'b0;
      assign scrub_corrected[1][index] = 1'b0;
      assign scrub_corrected[2][index] = 1'b0;
    end
  end

  assign cfg = compose(active);

  // The word places with no register leave their selects unused
  logic unused_selects;
  assign unused_selects = ^scrub_select;

`ifndef SYNTHESIS
  function automatic logic latch_rule(input logic [BURST_LEVELS-1:0] level_en,
                                      input logic [LATCH_WIDTH-1:0] latch);
    for (int level = 0; level < BURST_LEVELS; level++) begin
      if (level_en[level] && level > int'(latch)) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Reset words must decode back to the reset settings
  initial begin
    word_t [SettingWords-1:0] reset_words;
    for (int index = 0; index < SettingWords; index++) begin
      reset_words[index] = setting_reset(index);
    end
    a_reset_words :
    assert (compose(reset_words) == BURST_CFG_RESET)
    else $error("hdq_burst_ctrl_config: reset words do not match BURST_CFG_RESET");

    // The scrub places of the register file's flops hold no setting
    for (int place = PlaceEnable; place <= PlacePending; place++) begin
      a_place_unused :
      assert (setting_mask(place) == '0)
      else $error("hdq_burst_ctrl_config: scrub place %0d holds a setting", place);
    end
  end

  a_active_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n) enable && $past(
      enable
  ) && $changed(
      cfg
  ) |-> $past(
      boundary_next
  ))
  else $error("hdq_burst_ctrl_config: settings changed outside a boundary cycle while enabled");

  a_active_on_load :
  assert property (@(posedge clk) disable iff (!rst_n) !active_load |=> $stable(cfg))
  else $error("hdq_burst_ctrl_config: settings changed without a commit");

  a_apply_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary_next && commit_pending && !commit |=> !commit_pending && cfg == $past(
      compose(pending)
  ))
  else $error("hdq_burst_ctrl_config: pending set not applied at the boundary");

  a_nothing_pending_disabled :
  assert property (@(posedge clk) disable iff (!rst_n) !enable |-> !commit_pending)
  else $error("hdq_burst_ctrl_config: a commit pending while disabled");

  a_latch_rule_active :
  assert property (@(posedge clk) disable iff (!rst_n) latch_rule(cfg.level_en, cfg.latch))
  else $error("hdq_burst_ctrl_config: active LATCH below an enabled level");

  a_latch_rule_pending :
  assert property (@(posedge clk) disable iff (!rst_n) commit_pending |-> latch_rule(
      compose(pending).level_en, compose(pending).latch
  ))
  else $error("hdq_burst_ctrl_config: pending LATCH below an enabled level");
`endif

endmodule
