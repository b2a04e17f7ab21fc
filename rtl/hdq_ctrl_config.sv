// Shadow, pending and active configuration with the per-channel commit.
// COMMIT copies the shadow registers into the pending set and marks every channel
// pending. A channel takes the pending set in the cycle after the trigger reports an
// idle sample for it, or by force once the commit has waited out its time-out. Every
// word of the three sets is held in three copies and used through their vote, and a
// scrubber rewrites one word a cycle with its vote and reports the words it corrected.
// The unused shadow place 0x0D8 scrubs IRQ_MASK, which the register file holds in three
// copies. The snapshot settings are committed with the system settings, and the unit takes
// them when it arms. A COMMIT whose snapshot settings break the record rules is refused.
module hdq_ctrl_config
  import hdq_pkg::*;
#(
    parameter int unsigned TIMEOUT_CYCLES = COMMIT_TIMEOUT_SAMPLES * CYCLES_PER_SAMPLE
) (
    input logic clk,
    input logic rst_n,

    // Register lookup in the first access cycle
    input  logic [  APB_ADDR_WIDTH-1:0] lookup_addr,
    input  logic [  APB_DATA_WIDTH-1:0] lookup_wdata,
    input  logic [APB_DATA_WIDTH/8-1:0] lookup_strb,
    output logic                        lookup_hit,
    output logic [  APB_DATA_WIDTH-1:0] lookup_rdata,
    output logic                        lookup_legal,

    // Register write and commit at the end of the access phase
    input  logic                           write_valid,
    input  logic [     APB_ADDR_WIDTH-1:0] write_addr,
    input  logic [     APB_DATA_WIDTH-1:0] write_data,
    input  logic [   APB_DATA_WIDTH/8-1:0] write_strb,
    input  logic                           commit,
    output logic                           commit_legal,
    output logic [SNAP_PRESCALE_WIDTH-1:0] prescale_shadow,

    input hdq_ch_status_t [NUM_LANES-1:0] lane_status,

    output hdq_cfg_t                    cfg,
    output logic     [NUM_CHANNELS-1:0] pending,
    output logic     [NUM_CHANNELS-1:0] ch_restart,
    output logic     [NUM_CHANNELS-1:0] force_apply,
    output logic     [NUM_CHANNELS-1:0] settings_take,
    output logic                        feed_change,
    output logic                        commit_done,
    output logic                        commit_forced,

    // Scrub of IRQ_MASK, which the register file holds in three copies
    output logic scrub_irq_mask,
    input  logic irq_mask_corrected,

    output logic corrected
);

  localparam int unsigned GlobalWords = 32;
  localparam int unsigned GlobalIndexWidth = $clog2(GlobalWords);
  localparam int unsigned ChannelWords = 6;
  localparam int unsigned ChannelIndexWidth = 3;
  localparam int unsigned TimerWidth = $clog2(TIMEOUT_CYCLES);

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // Only the word index parameters below call these, so they never run in simulation
  /* verilator coverage_off */
  function automatic int unsigned global_index(input logic [APB_ADDR_WIDTH-1:0] addr);
    return (int'(addr) - int'(REG_NORMAL_DEADTIME)) >> 2;
  endfunction

  function automatic int unsigned snap_index(input logic [APB_ADDR_WIDTH-1:0] addr);
    return (int'(addr) - int'(REG_SNAP_CAPTURE_BASE)) >> 2;
  endfunction
  /* verilator coverage_on */

  localparam int unsigned SnapWords = snap_index(REG_WAVE_BURST) + 1;
  localparam int unsigned SnapIndexWidth = $clog2(SnapWords);

  // Word index of each shadowed global register
  localparam int unsigned GNormalDeadtime = global_index(REG_NORMAL_DEADTIME);
  localparam int unsigned GSatHoldoff = global_index(REG_SAT_HOLDOFF);
  localparam int unsigned GMaxDuration = global_index(REG_MAX_DURATION);
  localparam int unsigned GQual = global_index(REG_QUAL);
  localparam int unsigned GFilter = global_index(REG_FILTER);
  localparam int unsigned GEnergy = global_index(REG_ENERGY);
  localparam int unsigned GCfd = global_index(REG_CFD);
  localparam int unsigned GVeto = global_index(REG_VETO);
  localparam int unsigned GCpdMask = global_index(REG_CPD_MASK);
  localparam int unsigned GPairWindow = global_index(REG_PAIR_WINDOW);
  localparam int unsigned GLinkBudget = global_index(REG_LINK_BUDGET);
  localparam int unsigned GBudgetBurst = global_index(REG_BUDGET_BURST);
  localparam int unsigned GMinReserve = global_index(REG_MIN_RESERVE);
  localparam int unsigned GShare = global_index(REG_SHARE);
  localparam int unsigned GRamp = global_index(REG_RAMP);
  localparam int unsigned GLfsrSeed = global_index(REG_LFSR_SEED);
  localparam int unsigned GEngPeriod = global_index(REG_ENG_PERIOD);
  localparam int unsigned GSpecCtrl = global_index(REG_SPEC_CTRL);
  localparam int unsigned GSpecPeriod = global_index(REG_SPEC_PERIOD);
  localparam int unsigned GSpecMask = global_index(REG_SPEC_MASK);
  localparam int unsigned GSpecBudget = global_index(REG_SPEC_BUDGET);
  localparam int unsigned GSpecBurst = global_index(REG_SPEC_BURST);
  localparam int unsigned GPair = global_index(REG_PAIR_BASE);

  // Word index of each snapshot register
  localparam int unsigned SCapture = snap_index(REG_SNAP_CAPTURE_BASE);
  localparam int unsigned SCtrl = snap_index(REG_SNAP_CTRL);
  localparam int unsigned STrigMask = snap_index(REG_SNAP_TRIG_MASK);
  localparam int unsigned SPrescale = snap_index(REG_SNAP_PRESCALE);
  localparam int unsigned SPre = snap_index(REG_SNAP_PRE);
  localparam int unsigned SLength = snap_index(REG_SNAP_LENGTH);
  localparam int unsigned SWaveBudget = snap_index(REG_WAVE_BUDGET);
  localparam int unsigned SWaveBurst = snap_index(REG_WAVE_BURST);

  // Shadow place with no register, which scrubs IRQ_MASK
  localparam int unsigned PlaceIrqMask = GSpecBurst + 1;

  // The lane settings are the first words, and only they go through the pending set
  localparam int unsigned LaneWords = GVeto + 1;

  localparam int unsigned CThr = CH_THR_OFFSET >> 2;
  localparam int unsigned CMode = CH_MODE_OFFSET >> 2;
  localparam int unsigned CTrim = CH_TRIM_OFFSET >> 2;
  localparam int unsigned CShape = CH_SHAPE_OFFSET >> 2;
  localparam int unsigned CPz = CH_PZ_OFFSET >> 2;
  localparam int unsigned CSpec = CH_SPEC_OFFSET >> 2;

  // CH_SPEC is the last channel word and a system setting, so the pending set and the
  // channel's take stop short of it
  localparam int unsigned LaneChannelWords = CSpec;

  // Legal ranges
  localparam int unsigned MinDeadtime = 16;
  localparam int unsigned MinMaxDuration = 16;
  localparam int unsigned MinBaselineShift = 3;
  localparam int unsigned MaxBaselineShift = 6;
  localparam int unsigned MaxLinkBudget = CYCLES_PER_WINDOW;
  localparam int unsigned MaxMinReserve = 256;
  localparam int unsigned MaxRamp = 12;
  localparam int unsigned MaxEngPeriodMs = 1000;
  localparam int unsigned MaxSpecPeriodMs = 1000;
  localparam int unsigned MaxSpecBudget = CYCLES_PER_WINDOW;
  localparam int unsigned MinSnapPrescale = 1;
  localparam int unsigned MaxWaveBudget = CYCLES_PER_WINDOW;

  // Register layouts
  typedef struct packed {
    logic [15:0] reserved;
    logic [7:0]  fall_qual;
    logic [7:0]  rise_qual;
  } qual_reg_t;

  typedef struct packed {
    logic [15:0] baseline_slew;
    logic [8:0]  reserved_high;
    logic [2:0]  baseline_shift;
    logic [1:0]  reserved_low;
    logic [1:0]  fast_shift;
  } filter_reg_t;

  typedef struct packed {
    logic [2:0] reserved_high;
    logic [4:0] energy_shift;
    logic [7:0] pileup_guard;
    logic [5:0] reserved_low;
    logic [9:0] peak_delay;
  } energy_reg_t;

  typedef struct packed {
    logic [15:0] cfd_arm;
    logic [7:0]  cfd_window;
    logic        reserved_low;
    logic [2:0]  cfd_fraction;
    logic [3:0]  cfd_delay;
  } cfd_reg_t;

  typedef struct packed {
    logic [14:0] reserved_high;
    logic        action;
    logic [5:0]  reserved_low;
    logic [9:0]  veto_window;
  } veto_reg_t;

  typedef struct packed {
    logic [22:0]              reserved;
    logic                     enable;
    logic [CHANNEL_WIDTH-1:0] lo_gain;
    logic [CHANNEL_WIDTH-1:0] hi_gain;
  } pair_reg_t;

  typedef struct packed {
    logic signed [SAMPLE_WIDTH-1:0] thr_hi;
    logic signed [SAMPLE_WIDTH-1:0] thr_lo;
  } thr_reg_t;

  typedef struct packed {
    logic [28:0]   reserved;
    logic          enable;
    logic          invert;
    trigger_mode_e mode;
  } mode_reg_t;

  typedef struct packed {
    logic [11:0]               reserved;
    logic [PZ_SHIFT_WIDTH-1:0] pz_shift;
    logic [FLAT_WIDTH-1:0]     flat;
    logic [RISE_WIDTH-1:0]     rise;
  } shape_reg_t;

  typedef struct packed {
    logic [11:0]                  reserved;
    logic [SPEC_SHIFT_WIDTH-1:0]  shift;
    logic [SPEC_OFFSET_WIDTH-1:0] offset;
  } spec_bin_reg_t;

  typedef struct packed {
    logic [22:0]              reserved_high;
    logic                     enable;
    logic [3:0]               reserved_low;
    logic [CHANNEL_WIDTH-1:0] channel;
  } snap_capture_reg_t;

  typedef struct packed {
    logic [22:0] reserved_high;
    logic        burst_source;
    logic [1:0]  reserved_middle;
    snap_tap_e   tap;
    logic [1:0]  reserved_low;
    snap_mode_e  mode;
  } snap_ctrl_reg_t;

  // The register layouts carry reserved bits that no setting reads, so the decoding
  // functions below leave bits of their locals unused.
  /* verilator lint_off UNUSEDSIGNAL */

  // Writable bits of each register
  function automatic word_t global_mask(input int unsigned index);
    word_t mask;
    case (index)
      GNormalDeadtime, GSatHoldoff, GMaxDuration, GCpdMask, GLinkBudget, GBudgetBurst, GLfsrSeed,
          GSpecMask, GSpecBudget, GSpecBurst:
      mask = word_t'(16'hFFFF);
      GQual: mask = qual_reg_t'{reserved: '0, fall_qual: '1, rise_qual: '1};
      GFilter:
      mask = filter_reg_t'{baseline_slew: '1, baseline_shift: '1, fast_shift: '1, default: '0};
      GEnergy:
      mask = energy_reg_t'{energy_shift: '1, pileup_guard: '1, peak_delay: '1, default: '0};
      GCfd:
      mask = cfd_reg_t'{
          cfd_arm: '1,
          cfd_window: '1,
          cfd_fraction: '1,
          cfd_delay: '1,
          default: '0
      };
      GVeto: mask = veto_reg_t'{action: 1'b1, veto_window: '1, default: '0};
      GPairWindow: mask = word_t'(8'hFF);
      GMinReserve: mask = word_t'(9'h1FF);
      GShare: mask = word_t'(12'hFFF);
      GRamp: mask = word_t'(4'hF);
      GEngPeriod, GSpecPeriod: mask = word_t'(10'h3FF);
      GSpecCtrl: mask = word_t'(1'b1);
      default: begin
        if (index >= GPair && index < GPair + NUM_PAIRS) begin
          mask = pair_reg_t'{enable: 1'b1, lo_gain: '1, hi_gain: '1, default: '0};
        end else begin
          mask = '0;
        end
      end
    endcase
    return mask;
  endfunction

  // Only the MASK parameters of the channel words call this, so it never runs in simulation
  /* verilator coverage_off */
  function automatic word_t channel_mask(input int unsigned index);
    word_t mask;
    case (index)
      CThr: mask = '1;
      CMode: mask = mode_reg_t'{enable: 1'b1, invert: 1'b1, mode: MODE_FIXED, default: '0};
      CTrim: mask = word_t'({TRIM_WIDTH{1'b1}});
      CShape: mask = shape_reg_t'{pz_shift: '1, flat: '1, rise: '1, default: '0};
      CPz: mask = word_t'({PZ_M_WIDTH{1'b1}});
      CSpec: mask = spec_bin_reg_t'{shift: '1, offset: '1, default: '0};
      default: mask = '0;
    endcase
    return mask;
  endfunction
  /* verilator coverage_on */

  // Reset values, taken from the package's reset configuration
  function automatic word_t global_reset(input int unsigned index);
    word_t value;
    case (index)
      GNormalDeadtime: value = word_t'(CH_CFG_RESET.normal_deadtime);
      GSatHoldoff: value = word_t'(CH_CFG_RESET.sat_holdoff);
      GMaxDuration: value = word_t'(CH_CFG_RESET.max_duration);
      GQual:
      value = qual_reg_t'{
          reserved: '0,
          fall_qual: CH_CFG_RESET.fall_qual,
          rise_qual: CH_CFG_RESET.rise_qual
      };
      GFilter:
      value = filter_reg_t'{
          baseline_slew: CH_CFG_RESET.baseline_slew,
          baseline_shift: CH_CFG_RESET.baseline_shift,
          fast_shift: CH_CFG_RESET.fast_shift,
          default: '0
      };
      GEnergy:
      value = energy_reg_t'{
          energy_shift: CH_CFG_RESET.energy_shift,
          pileup_guard: CH_CFG_RESET.pileup_guard,
          peak_delay: CH_CFG_RESET.peak_delay,
          default: '0
      };
      GCfd:
      value = cfd_reg_t'{
          cfd_arm: CH_CFG_RESET.cfd_arm,
          cfd_window: CH_CFG_RESET.cfd_window,
          cfd_fraction: CH_CFG_RESET.cfd_fraction,
          cfd_delay: CH_CFG_RESET.cfd_delay,
          default: '0
      };
      GVeto:
      value = veto_reg_t'{
          action: SYS_CFG_RESET.veto_discard,
          veto_window: CH_CFG_RESET.veto_window,
          default: '0
      };
      GCpdMask: value = word_t'(SYS_CFG_RESET.cpd_mask);
      GPairWindow: value = word_t'(SYS_CFG_RESET.pair_window);
      GLinkBudget: value = word_t'(SYS_CFG_RESET.link_budget);
      GBudgetBurst: value = word_t'(SYS_CFG_RESET.budget_burst);
      GMinReserve: value = word_t'(SYS_CFG_RESET.min_reserve);
      GShare: value = word_t'(SYS_CFG_RESET.share);
      GRamp: value = word_t'(SYS_CFG_RESET.ramp);
      GLfsrSeed: value = word_t'(SYS_CFG_RESET.lfsr_seed);
      GEngPeriod: value = word_t'(SYS_CFG_RESET.eng_period_ms);
      GSpecCtrl: value = word_t'(SYS_CFG_RESET.spec.enable);
      GSpecPeriod: value = word_t'(SYS_CFG_RESET.spec.period_ms);
      GSpecMask: value = word_t'(SYS_CFG_RESET.spec.mask);
      GSpecBudget: value = word_t'(SYS_CFG_RESET.spec.budget);
      GSpecBurst: value = word_t'(SYS_CFG_RESET.spec.burst);
      default: begin
        if (index >= GPair && index < GPair + NUM_PAIRS) begin
          value = pair_reg_t'{
              enable: SYS_CFG_RESET.pairs[index-GPair].enable,
              lo_gain: SYS_CFG_RESET.pairs[index-GPair].lo_gain,
              hi_gain: SYS_CFG_RESET.pairs[index-GPair].hi_gain,
              default: '0
          };
        end else begin
          value = '0;
        end
      end
    endcase
    return value;
  endfunction

  function automatic word_t channel_reset(input int unsigned index);
    word_t value;
    case (index)
      CThr: value = thr_reg_t'{thr_hi: CH_CFG_RESET.thr_hi, thr_lo: CH_CFG_RESET.thr_lo};
      CMode:
      value = mode_reg_t'{
          enable: CH_CFG_RESET.enable,
          invert: CH_CFG_RESET.invert,
          mode: CH_CFG_RESET.mode,
          default: '0
      };
      CTrim: value = word_t'(unsigned'(CH_CFG_RESET.trim));
      CShape:
      value = shape_reg_t'{
          pz_shift: CH_CFG_RESET.pz_shift,
          flat: CH_CFG_RESET.flat,
          rise: CH_CFG_RESET.rise,
          default: '0
      };
      CPz: value = word_t'(CH_CFG_RESET.pz_m);
      CSpec:
      value = spec_bin_reg_t'{
          shift: SPEC_BIN_CFG_RESET.shift,
          offset: SPEC_BIN_CFG_RESET.offset,
          default: '0
      };
      // Every caller passes one of the five channel word indices
      /* verilator coverage_off */
      default: value = '0;
      /* verilator coverage_on */
    endcase
    return value;
  endfunction

  // Snapshot registers: writable bits, reset values and the checks of a single write
  function automatic word_t snap_mask(input int unsigned index);
    word_t mask;
    case (index)
      SCtrl: mask = snap_ctrl_reg_t'{burst_source: 1'b1, tap: snap_tap_e'('1), mode: snap_mode_e'('1),
                                     default: '0};
      STrigMask, SPrescale, SWaveBudget, SWaveBurst: mask = word_t'(16'hFFFF);
      SPre: mask = word_t'({SNAP_PRE_WIDTH{1'b1}});
      SLength: mask = word_t'({SNAP_LENGTH_WIDTH{1'b1}});
      default: begin
        if (index < SNAP_CHANNELS) begin
          mask = snap_capture_reg_t'{enable: 1'b1, channel: '1, default: '0};
        end else begin
          mask = '0;
        end
      end
    endcase
    return mask;
  endfunction

  function automatic word_t snap_reset(input int unsigned index);
    word_t value;
    case (index)
      SCtrl:
      value = snap_ctrl_reg_t'{
          burst_source: SNAP_CFG_RESET.burst_source,
          tap: SNAP_CFG_RESET.tap,
          mode: SNAP_CFG_RESET.mode,
          default: '0
      };
      STrigMask: value = word_t'(SNAP_CFG_RESET.trig_mask);
      SPrescale: value = word_t'(SNAP_CFG_RESET.prescale);
      SPre: value = word_t'(SNAP_CFG_RESET.pre);
      SLength: value = word_t'(SNAP_CFG_RESET.length);
      SWaveBudget: value = word_t'(SNAP_CFG_RESET.budget);
      SWaveBurst: value = word_t'(SNAP_CFG_RESET.burst);
      default: begin
        if (index < SNAP_CHANNELS) begin
          value = snap_capture_reg_t'{
              enable: SNAP_CFG_RESET.capture[index].enable,
              channel: SNAP_CFG_RESET.capture[index].channel,
              default: '0
          };
        end else begin
          value = '0;
        end
      end
    endcase
    return value;
  endfunction

  function automatic logic snap_legal(input int unsigned index, input word_t value);
    logic legal;
    case (index)
      SPrescale: legal = value[15:0] >= 16'(MinSnapPrescale);
      SWaveBudget: legal = value[15:0] <= 16'(MaxWaveBudget);
      SWaveBurst: legal = value[15:0] >= 16'(WAVE_BURST_MIN);
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

  // Record rules that a COMMIT checks on the whole snapshot shadow set
  function automatic logic snap_commit_legal(input word_t [SnapWords-1:0] words);
    snap_ctrl_reg_t                 control;
    snap_capture_reg_t              capture;
    logic [SNAP_LENGTH_WIDTH-1:0]   length;
    logic [SNAP_PRE_WIDTH-1:0]      pre;
    logic                           any_capture;
    control = snap_ctrl_reg_t'(words[SCtrl]);
    length = words[SLength][SNAP_LENGTH_WIDTH-1:0];
    pre = words[SPre][SNAP_PRE_WIDTH-1:0];
    any_capture = 1'b0;
    for (int index = 0; index < SNAP_CHANNELS; index++) begin
      capture = snap_capture_reg_t'(words[SCapture+index]);
      any_capture |= capture.enable;
    end
    return !length[0] && length >= SNAP_LENGTH_WIDTH'(SNAP_LENGTH_MIN) &&
        length <= SNAP_LENGTH_WIDTH'(SNAP_LENGTH_MAX) &&
        pre <= SNAP_PRE_WIDTH'(SNAP_PRE_MAX) && SNAP_LENGTH_WIDTH'(pre) <= length &&
        control.mode != SNAP_RESERVED && (control.mode == SNAP_OFF || any_capture);
  endfunction

  // Legal field values of a whole register word
  function automatic logic global_legal(input int unsigned index, input word_t value);
    qual_reg_t   qual;
    filter_reg_t filter;
    energy_reg_t energy;
    cfd_reg_t    cfd;
    logic        legal;
    qual   = qual_reg_t'(value);
    filter = filter_reg_t'(value);
    energy = energy_reg_t'(value);
    cfd    = cfd_reg_t'(value);
    case (index)
      GNormalDeadtime: legal = value[15:0] >= 16'(MinDeadtime);
      GMaxDuration: legal = value[15:0] >= 16'(MinMaxDuration);
      GSatHoldoff, GBudgetBurst: legal = value[15:0] != '0;
      GQual: legal = qual.rise_qual != '0 && qual.fall_qual != '0;
      GFilter:
      legal = filter.baseline_shift >= 3'(MinBaselineShift) &&
          filter.baseline_shift <= 3'(MaxBaselineShift);
      GEnergy: legal = energy.peak_delay != '0;
      GCfd: legal = cfd.cfd_delay != '0 && cfd.cfd_fraction != '0;
      GLinkBudget: legal = value[15:0] <= 16'(MaxLinkBudget);
      GMinReserve: legal = value[8:0] <= 9'(MaxMinReserve);
      GRamp: legal = value[3:0] <= 4'(MaxRamp);
      GEngPeriod: legal = value[9:0] != '0 && value[9:0] <= 10'(MaxEngPeriodMs);
      GSpecPeriod: legal = value[9:0] != '0 && value[9:0] <= 10'(MaxSpecPeriodMs);
      GSpecBudget: legal = value[15:0] <= 16'(MaxSpecBudget);
      GSpecBurst: legal = value[15:0] >= 16'(SPEC_BURST_MIN);
      GPairWindow: legal = value[PAIR_WINDOW_WIDTH-1:0] <= PAIR_WINDOW_WIDTH'(PAIR_WINDOW_MAX);
      default: legal = 1'b1;
    endcase
    return legal;
  endfunction

  // An enabled pair names two channels, and no channel of another enabled pair
  function automatic logic pair_legal(input int unsigned written, input word_t value,
                                      input word_t [GlobalWords-1:0] shadow);
    pair_reg_t pair;
    pair_reg_t other;
    logic      legal;
    pair  = pair_reg_t'(value);
    legal = !pair.enable || pair.hi_gain != pair.lo_gain;
    for (int index = 0; index < NUM_PAIRS; index++) begin
      other = pair_reg_t'(shadow[GPair+index]);
      if (pair.enable && other.enable && index != written && (
          other.hi_gain == pair.hi_gain || other.hi_gain == pair.lo_gain ||
          other.lo_gain == pair.hi_gain || other.lo_gain == pair.lo_gain)) begin
        legal = 1'b0;
      end
    end
    return legal;
  endfunction

  function automatic logic shape_legal(input word_t value);
    shape_reg_t shape;
    shape = shape_reg_t'(value);
    return shape.rise != '0 && shape.rise <= RISE_WIDTH'(MAX_RISE) &&
        shape.flat <= FLAT_WIDTH'(MAX_FLAT);
  endfunction

  // Channel blocks are 32 bytes and the base is aligned to them, so the channel number is
  // a narrow difference of the block bits.
  function automatic logic [CHANNEL_WIDTH-1:0] channel_of(input logic [APB_ADDR_WIDTH-1:0] addr);
    return addr[5+:CHANNEL_WIDTH] - REG_CHANNEL_BASE[5+:CHANNEL_WIDTH];
  endfunction

  // Register words to settings
  function automatic hdq_ch_cfg_t compose_channel(input word_t [LaneWords-1:0] lane,
                                                  input word_t [LaneChannelWords-1:0] words);
    hdq_ch_cfg_t result;
    qual_reg_t   qual;
    filter_reg_t filter;
    energy_reg_t energy;
    cfd_reg_t    cfd;
    veto_reg_t   veto;
    thr_reg_t    thr;
    mode_reg_t   mode;
    shape_reg_t  shape;
    qual                   = qual_reg_t'(lane[GQual]);
    filter                 = filter_reg_t'(lane[GFilter]);
    energy                 = energy_reg_t'(lane[GEnergy]);
    cfd                    = cfd_reg_t'(lane[GCfd]);
    veto                   = veto_reg_t'(lane[GVeto]);
    thr                    = thr_reg_t'(words[CThr]);
    mode                   = mode_reg_t'(words[CMode]);
    shape                  = shape_reg_t'(words[CShape]);

    result.enable          = mode.enable;
    result.mode            = mode.mode;
    result.invert          = mode.invert;
    result.trim            = words[CTrim][TRIM_WIDTH-1:0];
    result.thr_lo          = thr.thr_lo;
    result.thr_hi          = thr.thr_hi;
    result.rise            = shape.rise;
    result.flat            = shape.flat;
    result.pz_m            = words[CPz][PZ_M_WIDTH-1:0];
    result.pz_shift        = shape.pz_shift;
    result.fast_shift      = filter.fast_shift;
    result.baseline_shift  = filter.baseline_shift;
    result.baseline_slew   = filter.baseline_slew;
    result.rise_qual       = qual.rise_qual;
    result.fall_qual       = qual.fall_qual;
    result.normal_deadtime = lane[GNormalDeadtime][15:0];
    result.sat_holdoff     = lane[GSatHoldoff][15:0];
    result.max_duration    = lane[GMaxDuration][15:0];
    result.peak_delay      = energy.peak_delay;
    result.pileup_guard    = energy.pileup_guard;
    result.energy_shift    = energy.energy_shift;
    result.cfd_delay       = cfd.cfd_delay;
    result.cfd_fraction    = cfd.cfd_fraction;
    result.cfd_window      = cfd.cfd_window;
    result.cfd_arm         = cfd.cfd_arm;
    result.veto_window     = veto.veto_window;
    return result;
  endfunction

  function automatic hdq_sys_cfg_t compose_system(
      input word_t [GlobalWords-1:0] words,
      input word_t [NUM_CHANNELS-1:0][ChannelWords-1:0] channel_words,
      input word_t [SnapWords-1:0] snap_words);
    hdq_sys_cfg_t      result;
    veto_reg_t         veto;
    pair_reg_t         pair;
    spec_bin_reg_t     bin;
    snap_ctrl_reg_t    control;
    snap_capture_reg_t capture;
    veto                = veto_reg_t'(words[GVeto]);
    result.cpd_mask     = words[GCpdMask][NUM_CHANNELS-1:0];
    result.veto_discard = veto.action;
    result.pair_window  = words[GPairWindow][7:0];
    for (int pair_index = 0; pair_index < NUM_PAIRS; pair_index++) begin
      pair                             = pair_reg_t'(words[GPair+pair_index]);
      result.pairs[pair_index].enable  = pair.enable;
      result.pairs[pair_index].hi_gain = pair.hi_gain;
      result.pairs[pair_index].lo_gain = pair.lo_gain;
    end
    result.link_budget    = words[GLinkBudget][15:0];
    result.budget_burst   = words[GBudgetBurst][15:0];
    result.min_reserve    = words[GMinReserve][8:0];
    result.share          = words[GShare][11:0];
    result.ramp           = words[GRamp][3:0];
    result.lfsr_seed      = words[GLfsrSeed][15:0];
    result.eng_period_ms  = words[GEngPeriod][9:0];
    result.spec.enable    = words[GSpecCtrl][0];
    result.spec.period_ms = words[GSpecPeriod][9:0];
    result.spec.mask      = words[GSpecMask][NUM_CHANNELS-1:0];
    result.spec.budget    = words[GSpecBudget][15:0];
    result.spec.burst     = words[GSpecBurst][15:0];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      bin = spec_bin_reg_t'(channel_words[channel][CSpec]);
      result.spec.bin_map[channel].offset = bin.offset;
      result.spec.bin_map[channel].shift = bin.shift;
    end
    control                  = snap_ctrl_reg_t'(snap_words[SCtrl]);
    result.snap.mode         = control.mode;
    result.snap.tap          = control.tap;
    result.snap.burst_source = control.burst_source;
    result.snap.trig_mask    = snap_words[STrigMask][NUM_CHANNELS-1:0];
    result.snap.prescale     = snap_words[SPrescale][SNAP_PRESCALE_WIDTH-1:0];
    result.snap.pre          = snap_words[SPre][SNAP_PRE_WIDTH-1:0];
    result.snap.length       = snap_words[SLength][SNAP_LENGTH_WIDTH-1:0];
    result.snap.budget       = snap_words[SWaveBudget][BUDGET_WIDTH-1:0];
    result.snap.burst        = snap_words[SWaveBurst][BUDGET_WIDTH-1:0];
    for (int index = 0; index < SNAP_CHANNELS; index++) begin
      capture                            = snap_capture_reg_t'(snap_words[SCapture+index]);
      result.snap.capture[index].enable  = capture.enable;
      result.snap.capture[index].channel = capture.channel;
    end
    return result;
  endfunction

  // Fields whose change restarts the channel's baseline and shaping
  function automatic logic front_end_changed(input hdq_ch_cfg_t next, input hdq_ch_cfg_t now);
    return next.enable != now.enable || next.mode != now.mode || next.invert != now.invert ||
        next.trim != now.trim || next.rise != now.rise || next.flat != now.flat ||
        next.pz_m != now.pz_m || next.pz_shift != now.pz_shift ||
        next.fast_shift != now.fast_shift || next.baseline_shift != now.baseline_shift ||
        next.baseline_slew != now.baseline_slew;
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // System settings that decide which reports reach admission, and their spectrum bins. The
  // other system settings are left out of the compare.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic feed_settings_differ(input hdq_sys_cfg_t next, input hdq_sys_cfg_t now);
    return next.spec.bin_map != now.spec.bin_map || next.pairs != now.pairs ||
        next.pair_window != now.pair_window || next.cpd_mask != now.cpd_mask ||
        next.veto_discard != now.veto_discard;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Voted words of the three sets
  word_t        [      GlobalWords-1:0]                       shadow_global;
  word_t        [     NUM_CHANNELS-1:0][    ChannelWords-1:0] shadow_channel;
  word_t        [        SnapWords-1:0]                       shadow_snap;
  word_t        [        LaneWords-1:0]                       pending_lane;
  word_t        [     NUM_CHANNELS-1:0][LaneChannelWords-1:0] pending_channel;
  hdq_ch_cfg_t  [     NUM_CHANNELS-1:0]                       active_channel;
  hdq_sys_cfg_t                                               active_system;
  logic         [       TimerWidth-1:0]                       timer;

  // Register lookup
  logic                                                       lookup_global;
  logic                                                       lookup_channel_region;
  logic         [ GlobalIndexWidth-1:0]                       lookup_global_index;
  logic         [    CHANNEL_WIDTH-1:0]                       lookup_channel;
  logic         [ChannelIndexWidth-1:0]                       lookup_channel_index;
  logic         [      GlobalWords-1:0]                       global_ok;
  logic         [     NUM_CHANNELS-1:0]                       shape_ok;
  logic                                                       lookup_snap;
  logic         [   SnapIndexWidth-1:0]                       lookup_snap_index;
  logic         [        SnapWords-1:0]                       snap_ok;

  assign lookup_global = lookup_addr >= REG_NORMAL_DEADTIME && lookup_addr < REG_CHANNEL_BASE;
  assign lookup_channel_region = lookup_addr >= REG_CHANNEL_BASE &&
      lookup_addr < REG_CHANNEL_BASE + APB_ADDR_WIDTH'(NUM_CHANNELS * CHANNEL_STRIDE);
  assign lookup_global_index = lookup_addr[2+:GlobalIndexWidth];
  assign lookup_channel = channel_of(lookup_addr);
  assign lookup_channel_index = lookup_addr[2+:ChannelIndexWidth];
  assign lookup_snap = lookup_addr >= REG_SNAP_CAPTURE_BASE && lookup_addr <= REG_WAVE_BURST;
  assign lookup_snap_index = SnapIndexWidth'((lookup_addr - REG_SNAP_CAPTURE_BASE) >> 2);

  // Each register's merged value is checked on its own, so the checks run beside the
  // address decode rather than after it.
  always_comb begin
    for (int index = 0; index < GlobalWords; index++) begin
      global_ok[index] = global_legal(
          index, merge_bytes(shadow_global[index], lookup_wdata, lookup_strb) & global_mask(index));
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      word_t written;
      written = merge_bytes(shadow_global[GPair+pair], lookup_wdata, lookup_strb);
      global_ok[GPair+pair] = pair_legal(pair, written & global_mask(GPair + pair), shadow_global);
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      shape_ok[channel] =
          shape_legal(merge_bytes(shadow_channel[channel][CShape], lookup_wdata, lookup_strb));
    end
    for (int index = 0; index < SnapWords; index++) begin
      snap_ok[index] = snap_legal(
          index, merge_bytes(shadow_snap[index], lookup_wdata, lookup_strb) & snap_mask(index));
    end
  end

  assign commit_legal = snap_commit_legal(shadow_snap);
  assign prescale_shadow = shadow_snap[SPrescale][SNAP_PRESCALE_WIDTH-1:0];

  always_comb begin
    lookup_hit   = 1'b0;
    lookup_rdata = '0;
    lookup_legal = 1'b1;
    if (lookup_global) begin
      lookup_hit   = global_mask(int'(lookup_global_index)) != '0;
      lookup_rdata = shadow_global[lookup_global_index];
      lookup_legal = global_ok[lookup_global_index];
    end else if (lookup_channel_region && lookup_channel_index < ChannelIndexWidth'(ChannelWords)) begin
      lookup_hit = 1'b1;
      for (int index = 0; index < ChannelWords; index++) begin
        if (lookup_channel_index == ChannelIndexWidth'(index)) begin
          lookup_rdata = shadow_channel[lookup_channel][index];
        end
      end
      if (lookup_channel_index == ChannelIndexWidth'(CShape)) begin
        lookup_legal = shape_ok[lookup_channel];
      end
    end else if (lookup_snap) begin
      lookup_hit = 1'b1;
      for (int index = 0; index < SnapWords; index++) begin
        if (lookup_snap_index == SnapIndexWidth'(index)) begin
          lookup_rdata = shadow_snap[index];
          lookup_legal = snap_ok[index];
        end
      end
    end
  end

  // Scrub order: shadow, pending, then active
  localparam int unsigned ScrubShadowChannel = GlobalWords;
  localparam int unsigned ScrubShadowSnap = ScrubShadowChannel + NUM_CHANNELS * ChannelWords;
  localparam int unsigned ScrubPendingLane = ScrubShadowSnap + SnapWords;
  localparam int unsigned ScrubPendingChannel = ScrubPendingLane + LaneWords;
  localparam int unsigned ScrubActiveChannel = ScrubPendingChannel +
      NUM_CHANNELS * LaneChannelWords;
  localparam int unsigned ScrubActiveSystem = ScrubActiveChannel + NUM_CHANNELS;
  localparam int unsigned ScrubWords = ScrubActiveSystem + 1;

  logic [ScrubWords-1:0] scrub_select;
  logic [ScrubWords-1:0] scrub_corrected;
  logic [ScrubWords-1:0] place_corrected;

  always_comb begin
    place_corrected               = scrub_corrected;
    place_corrected[PlaceIrqMask] = irq_mask_corrected;
  end

  hdq_ctrl_scrub #(
      .WORDS(ScrubWords)
  ) u_scrub (
      .clk           (clk),
      .rst_n         (rst_n),
      .select        (scrub_select),
      .word_corrected(place_corrected),
      .corrected     (corrected)
  );

  assign scrub_irq_mask = scrub_select[PlaceIrqMask];

  // Shadow set
  logic                         write_global;
  logic                         write_channel_region;
  logic [ GlobalIndexWidth-1:0] write_global_index;
  logic [    CHANNEL_WIDTH-1:0] write_channel;
  logic [ChannelIndexWidth-1:0] write_channel_index;
  logic                         write_snap;
  logic [   SnapIndexWidth-1:0] write_snap_index;

  assign write_global = write_valid && write_addr >= REG_NORMAL_DEADTIME &&
      write_addr < REG_CHANNEL_BASE;
  assign write_channel_region = write_valid && write_addr >= REG_CHANNEL_BASE &&
      write_addr < REG_CHANNEL_BASE + APB_ADDR_WIDTH'(NUM_CHANNELS * CHANNEL_STRIDE);
  assign write_global_index = write_addr[2+:GlobalIndexWidth];
  assign write_channel = channel_of(write_addr);
  assign write_channel_index = write_addr[2+:ChannelIndexWidth];
  assign write_snap = write_valid && write_addr >= REG_SNAP_CAPTURE_BASE &&
      write_addr <= REG_WAVE_BURST;
  assign write_snap_index = SnapIndexWidth'((write_addr - REG_SNAP_CAPTURE_BASE) >> 2);

  for (genvar index = 0; index < GlobalWords; index++) begin : g_shadow_global
    hdq_ctrl_tmr #(
        .WIDTH      (APB_DATA_WIDTH),
        .MASK       (global_mask(index)),
        .RESET_VALUE(global_reset(index))
    ) u_word (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (write_global && write_global_index == GlobalIndexWidth'(index)),
        .load_value(merge_bytes(shadow_global[index], write_data, write_strb)),
        .scrub     (scrub_select[index]),
        .value     (shadow_global[index]),
        .corrected (scrub_corrected[index])
    );
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_shadow_channel
    for (genvar index = 0; index < ChannelWords; index++) begin : g_word
      localparam int unsigned Word = ScrubShadowChannel + channel * ChannelWords + index;

      logic load;

      assign load = write_channel_region && write_channel == CHANNEL_WIDTH'(channel) &&
          write_channel_index == ChannelIndexWidth'(index);

      hdq_ctrl_tmr #(
          .WIDTH      (APB_DATA_WIDTH),
          .MASK       (channel_mask(index)),
          .RESET_VALUE(channel_reset(index))
      ) u_word (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (load),
          .load_value(merge_bytes(shadow_channel[channel][index], write_data, write_strb)),
          .scrub     (scrub_select[Word]),
          .value     (shadow_channel[channel][index]),
          .corrected (scrub_corrected[Word])
      );
    end
  end

  for (genvar index = 0; index < SnapWords; index++) begin : g_shadow_snap
    hdq_ctrl_tmr #(
        .WIDTH      (APB_DATA_WIDTH),
        .MASK       (snap_mask(index)),
        .RESET_VALUE(snap_reset(index))
    ) u_word (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (write_snap && write_snap_index == SnapIndexWidth'(index)),
        .load_value(merge_bytes(shadow_snap[index], write_data, write_strb)),
        .scrub     (scrub_select[ScrubShadowSnap+index]),
        .value     (shadow_snap[index]),
        .corrected (scrub_corrected[ScrubShadowSnap+index])
    );
  end

  // Pending set, loaded from the voted shadow by COMMIT
  for (genvar index = 0; index < LaneWords; index++) begin : g_pending_lane
    hdq_ctrl_tmr #(
        .WIDTH      (APB_DATA_WIDTH),
        .MASK       (global_mask(index)),
        .RESET_VALUE(global_reset(index))
    ) u_word (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (commit),
        .load_value(shadow_global[index]),
        .scrub     (scrub_select[ScrubPendingLane+index]),
        .value     (pending_lane[index]),
        .corrected (scrub_corrected[ScrubPendingLane+index])
    );
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_pending_channel
    for (genvar index = 0; index < LaneChannelWords; index++) begin : g_word
      localparam int unsigned Word = ScrubPendingChannel + channel * LaneChannelWords + index;

      hdq_ctrl_tmr #(
          .WIDTH      (APB_DATA_WIDTH),
          .MASK       (channel_mask(index)),
          .RESET_VALUE(channel_reset(index))
      ) u_word (
          .clk       (clk),
          .rst_n     (rst_n),
          .load      (commit),
          .load_value(shadow_channel[channel][index]),
          .scrub     (scrub_select[Word]),
          .value     (pending_channel[channel][index]),
          .corrected (scrub_corrected[Word])
      );
    end
  end

  // Apply decisions
  hdq_ch_cfg_t [NUM_CHANNELS-1:0] next_channel;
  logic        [NUM_CHANNELS-1:0] slot_seen;
  logic        [NUM_CHANNELS-1:0] idle_seen;
  logic        [NUM_CHANNELS-1:0] apply_idle;
  logic        [NUM_CHANNELS-1:0] apply_force;
  logic        [NUM_CHANNELS-1:0] applied;
  logic                           timed_out;
  logic                           timed_out_last;
  logic                           idle_allowed;

  assign timed_out = timer == TimerWidth'(TIMEOUT_CYCLES - 1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      timed_out_last <= 1'b0;
    end else begin
      timed_out_last <= timed_out;
    end
  end

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      next_channel[channel] = compose_channel(pending_lane, pending_channel[channel]);
      slot_seen[channel] = lane_status[channel/NUM_SLOTS].slot == SLOT_WIDTH'(channel % NUM_SLOTS);
      idle_seen[channel] = slot_seen[channel] && lane_status[channel/NUM_SLOTS].valid &&
          lane_status[channel/NUM_SLOTS].idle;
    end
  end

  // A COMMIT re-marks every channel, so nothing applies in its cycle and the old pending
  // set is never taken after the new one was copied.
  //
  // After the time-out each channel is forced in the cycle its own slot's status passes,
  // as an idle take would be. Every stage of the lane then meets the apply on the same
  // sample, whereas one pulse for all slots would reach the baseline and the shaper on
  // different samples of some slots. Only the first timed-out cycle still takes an idle
  // status normally, and the slot count runs even while a lane is invalid.
  assign idle_allowed = !timed_out || !timed_out_last;
  assign apply_idle = (commit || !idle_allowed) ? '0 : pending & idle_seen;
  assign apply_force  = (commit || !timed_out) ? '0
                      : pending & slot_seen & ~(idle_allowed ? idle_seen : '0);
  assign applied = apply_idle | apply_force;

  // Active set, channels loaded by their apply and the system settings by COMMIT
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_active_channel
    hdq_ctrl_tmr #(
        .WIDTH      ($bits(hdq_ch_cfg_t)),
        .RESET_VALUE(CH_CFG_RESET)
    ) u_word (
        .clk       (clk),
        .rst_n     (rst_n),
        .load      (applied[channel]),
        .load_value(next_channel[channel]),
        .scrub     (scrub_select[ScrubActiveChannel+channel]),
        .value     (active_channel[channel]),
        .corrected (scrub_corrected[ScrubActiveChannel+channel])
    );
  end

  hdq_ctrl_tmr #(
      .WIDTH      ($bits(hdq_sys_cfg_t)),
      .RESET_VALUE(SYS_CFG_RESET)
  ) u_active_system (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (commit),
      .load_value(compose_system(shadow_global, shadow_channel, shadow_snap)),
      .scrub     (scrub_select[ScrubActiveSystem]),
      .value     (active_system),
      .corrected (scrub_corrected[ScrubActiveSystem])
  );

  // Takes that change a channel's lane settings
  //
  // The compare is registered, so the take pulse does not wait on the votes and a wide
  // compare. A flag is stale only in the cycle after a COMMIT, when the pending set has
  // just been loaded, so the COMMIT cycle compares the shadow set instead.
  hdq_ch_cfg_t [NUM_CHANNELS-1:0] compare_channel;
  logic        [NUM_CHANNELS-1:0] take_changes;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      compare_channel[channel] = commit ?
          compose_channel(shadow_global[LaneWords-1:0],
                          shadow_channel[channel][LaneChannelWords-1:0]) : next_channel[channel];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_changes <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        take_changes[channel] <= compare_channel[channel] != active_channel[channel];
      end
    end
  end

  assign settings_take = applied & take_changes;

  // A COMMIT that changes what the burst feed counts pulses in the cycle its system
  // settings become active. The shadow set cannot change in the COMMIT cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_change <= 1'b0;
    end else begin
      feed_change <= commit && feed_settings_differ(
          compose_system(shadow_global, shadow_channel, shadow_snap), active_system);
    end
  end

  // Pending flags, time-out and apply pulses
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending       <= '0;
      timer         <= '0;
      ch_restart    <= '0;
      force_apply   <= '0;
      commit_done   <= 1'b0;
      commit_forced <= 1'b0;
    end else begin
      if (commit) begin
        pending <= '1;
        timer   <= '0;
      end else begin
        pending <= pending & ~applied;
        if (pending != '0 && !timed_out) begin
          timer <= timer + 1'b1;
        end
      end

      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        ch_restart[channel] <= apply_force[channel] ||
            (apply_idle[channel] &&
             front_end_changed(next_channel[channel], active_channel[channel]));
      end

      force_apply   <= apply_force;
      commit_done   <= pending != '0 && applied != '0 && (pending & ~applied) == '0;
      commit_forced <= apply_force != '0;
    end
  end

  assign cfg.ch  = active_channel;
  assign cfg.sys = active_system;

`ifndef SYNTHESIS
  // Reset words must decode back to the reset configuration
  initial begin
    word_t [ GlobalWords-1:0] reset_global;
    word_t [ChannelWords-1:0] reset_channel;
    word_t [   SnapWords-1:0] reset_snap;
    for (int index = 0; index < GlobalWords; index++) begin
      reset_global[index] = global_reset(index);
    end
    for (int index = 0; index < ChannelWords; index++) begin
      reset_channel[index] = channel_reset(index);
    end
    for (int index = 0; index < SnapWords; index++) begin
      reset_snap[index] = snap_reset(index);
    end
    a_channel_reset_words :
    assert (compose_channel(
        reset_global[LaneWords-1:0], reset_channel[LaneChannelWords-1:0]
    ) == CH_CFG_RESET)
    else $error("hdq_ctrl_config: channel reset words do not match CH_CFG_RESET");
    a_system_reset_words :
    assert (compose_system(
        reset_global, {NUM_CHANNELS{reset_channel}}, reset_snap
    ) == SYS_CFG_RESET)
    else $error("hdq_ctrl_config: system reset words do not match SYS_CFG_RESET");

    // The scrub place of IRQ_MASK holds no setting
    a_place_unused :
    assert (global_mask(PlaceIrqMask) == '0)
    else $error("hdq_ctrl_config: scrub place %0d holds a setting", PlaceIrqMask);
  end

  // Coverage counts the declaration as a block of its own, which the assertions never enter
  /* verilator coverage_off */
  property p_active_changes_only_on_apply(int channel);
    @(posedge clk) disable iff (!rst_n) !applied[channel] |=> $stable(
        active_channel[channel]
    );
  endproperty
  /* verilator coverage_on */

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_channel_assert
    a_channel_changes_on_apply :
    assert property (p_active_changes_only_on_apply(channel))
    else $error("hdq_ctrl_config: channel %0d changed without an apply", channel);

    a_take_changes_active :
    assert property (@(posedge clk) disable iff (!rst_n) applied[channel] |=> $changed(
        active_channel[channel]
    ) == $past(
        settings_take[channel]
    ))
    else $error("hdq_ctrl_config: settings_take disagrees with the change on channel %0d", channel);

    a_forced_apply_restarts :
    assert property (@(posedge clk) disable iff (!rst_n) force_apply[channel] |-> ch_restart[channel])
    else $error("hdq_ctrl_config: forced apply without restart on channel %0d", channel);
  end

  // The reset set passes the record rules, and so does every set a COMMIT made active
  a_snap_commit_legal :
  assert property (@(posedge clk) disable iff (!rst_n) commit |-> commit_legal)
  else $error("hdq_ctrl_config: COMMIT taken with snapshot settings that break the record rules");

  a_system_changes_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) !commit |=> $stable(active_system))
  else $error("hdq_ctrl_config: system settings changed without a commit");

  a_feed_change_on_commit :
  assert property (@(posedge clk) disable iff (!rst_n) feed_change == ($past(
      commit
  ) && feed_settings_differ(
      active_system, $past(active_system)
  )))
  else $error("hdq_ctrl_config: feed change pulse disagrees with the committed system settings");

  a_applied_was_pending :
  assert property (@(posedge clk) disable iff (!rst_n) (applied & ~pending) == '0)
  else $error("hdq_ctrl_config: a channel applied without being pending");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_timeout_assert
    a_timeout_applies :
    assert property (@(posedge clk) disable iff (!rst_n)
        timed_out && !commit && pending[channel] && slot_seen[channel] |-> applied[channel])
    else
      $error(
          "hdq_ctrl_config: channel %0d still pending at its status after the time-out", channel
      );
  end
`endif

endmodule
