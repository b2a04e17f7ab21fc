// Register map and packet formats as software sees them
package hdq_regs_pkg;

  typedef logic [11:0] addr_t;

  localparam int NumPairs = 8;

  // global registers
  localparam addr_t ID = 12'h000;
  localparam addr_t VERSION = 12'h004;
  localparam addr_t CTRL = 12'h008;
  localparam addr_t COMMIT = 12'h00C;
  localparam addr_t CMD = 12'h010;
  localparam addr_t STATUS = 12'h014;
  localparam addr_t COMMIT_PENDING = 12'h018;
  localparam addr_t IRQ_STATUS = 12'h01C;
  localparam addr_t IRQ_MASK = 12'h020;
  localparam addr_t TIME_LOAD_HI = 12'h024;
  localparam addr_t TIME_LOAD_LO = 12'h028;
  localparam addr_t TIME_NOW_HI = 12'h02C;
  localparam addr_t TIME_NOW_LO = 12'h030;
  localparam addr_t PPS_PERIOD = 12'h034;
  localparam addr_t ERROR_COUNTS = 12'h038;
  localparam addr_t LANE_STATUS = 12'h03C;

  function automatic addr_t PATTERN_ERRORS(input int unsigned lane);
    return addr_t'(12'h040 + 4 * lane);
  endfunction

  localparam addr_t CONFIG_CORRECTIONS = 12'h054;
  localparam addr_t SPEC_OVERRUNS = 12'h058;
  localparam addr_t SPEC_ERRORS = 12'h05C;
  localparam addr_t BURST_COUNT = 12'h060;
  localparam addr_t SNAP_CAPTURES = 12'h064;
  localparam addr_t SNAP_MISSED = 12'h068;
  localparam addr_t SNAP_ERRORS = 12'h06C;

  localparam logic [31:0] ID_VALUE = 32'h4844_5141;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0300;

  // CTRL, CMD and STATUS bits
  localparam logic [31:0] ACQ_EN = 32'h1;
  localparam int TestPatternLsb = 4;
  localparam logic [31:0] BURST_EN = 32'h100;
  localparam logic [31:0] REALIGN = 32'h1;
  localparam logic [31:0] FLUSH = 32'h2;
  localparam logic [31:0] TIME_SET = 32'h4;
  localparam logic [31:0] SNAP_ARM = 32'h8;
  localparam logic [31:0] SNAP_FORCE = 32'h10;
  localparam logic [31:0] SNAP_ABORT = 32'h20;
  localparam int StatusLocked = 0;
  localparam int StatusStopped = 1;
  localparam int StatusBufferReady = 2;
  localparam int StatusFlushBusy = 3;
  localparam int StatusCommitBusy = 4;
  localparam int StatusSpecActive = 5;
  localparam int StatusSpecBusy = 6;
  localparam int StatusSnapArmed = 7;
  localparam int StatusSnapFilling = 8;
  localparam int StatusSnapSending = 9;

  // IRQ_STATUS bits
  localparam int IrqAlignError = 0;
  localparam int IrqPatternError = 1;
  localparam int IrqTimeFifoDrop = 2;
  localparam int IrqSingleError = 3;
  localparam int IrqDoubleError = 4;
  localparam int IrqCommitDone = 5;
  localparam int IrqCommitForced = 6;
  localparam int IrqEngMerged = 7;
  localparam int IrqConfigUpset = 8;
  localparam int IrqSpecOverrun = 9;
  localparam int IrqSpecSingle = 10;
  localparam int IrqSpecDouble = 11;
  localparam int IrqBurst = 12;
  localparam int IrqSnapReady = 13;
  localparam logic [31:0] IrqAll = 32'h3FFF;

  // shadowed settings
  localparam addr_t NORMAL_DEADTIME = 12'h080;
  localparam addr_t SAT_HOLDOFF = 12'h084;
  localparam addr_t MAX_DURATION = 12'h088;
  localparam addr_t QUAL = 12'h08C;
  localparam addr_t FILTER = 12'h090;
  localparam addr_t ENERGY = 12'h094;
  localparam addr_t CFD = 12'h098;
  localparam addr_t VETO = 12'h09C;
  localparam addr_t CPD_MASK = 12'h0A0;
  localparam addr_t PAIR_WINDOW = 12'h0A4;
  localparam addr_t LINK_BUDGET = 12'h0A8;
  localparam addr_t BUDGET_BURST = 12'h0AC;
  localparam addr_t MIN_RESERVE = 12'h0B0;
  localparam addr_t SHARE = 12'h0B4;
  localparam addr_t RAMP = 12'h0B8;
  localparam addr_t LFSR_SEED = 12'h0BC;
  localparam addr_t ENG_PERIOD = 12'h0C0;
  localparam addr_t SPEC_CTRL = 12'h0C4;
  localparam addr_t SPEC_PERIOD = 12'h0C8;
  localparam addr_t SPEC_MASK = 12'h0CC;
  localparam addr_t SPEC_BUDGET = 12'h0D0;
  localparam addr_t SPEC_BURST = 12'h0D4;

  localparam logic [31:0] SPEC_ENABLE = 32'h1;

  // snapshot settings
  function automatic addr_t SNAP_CAPTURE(input int unsigned capture);
    return addr_t'(12'h300 + 4 * capture);
  endfunction

  localparam addr_t SNAP_CTRL = 12'h310;
  localparam addr_t SNAP_TRIG_MASK = 12'h314;
  localparam addr_t SNAP_PRESCALE = 12'h318;
  localparam addr_t SNAP_PRE = 12'h31C;
  localparam addr_t SNAP_LENGTH = 12'h320;
  localparam addr_t WAVE_BUDGET = 12'h324;
  localparam addr_t WAVE_BURST = 12'h328;
  localparam int NumCaptures = 4;

  localparam int SnapOff = 0;
  localparam int SnapSingle = 1;
  localparam int SnapContinuous = 2;
  localparam int TapRaw = 0;
  localparam int TapBaselineSub = 1;
  localparam int TapFast = 2;
  localparam int TapShaped = 3;

  function automatic logic [31:0] snap_capture(input int unsigned channel, input bit enable);
    return {23'h0, enable, 4'h0, 4'(channel)};
  endfunction

  function automatic logic [31:0] snap_ctrl(input int unsigned mode, input int unsigned tap,
                                            input bit burst);
    return {23'h0, burst, 2'h0, 2'(tap), 2'h0, 2'(mode)};
  endfunction

  function automatic addr_t PAIR(input int unsigned index);
    return addr_t'(12'h0E0 + 4 * index);
  endfunction

  // per-channel settings
  function automatic addr_t channel_reg(input int unsigned channel, input int unsigned offset);
    return addr_t'(12'h100 + 12'h20 * channel + offset);
  endfunction

  function automatic addr_t CH_THR(input int unsigned channel);
    return channel_reg(channel, 'h00);
  endfunction

  function automatic addr_t CH_MODE(input int unsigned channel);
    return channel_reg(channel, 'h04);
  endfunction

  function automatic addr_t CH_TRIM(input int unsigned channel);
    return channel_reg(channel, 'h08);
  endfunction

  function automatic addr_t CH_SHAPE(input int unsigned channel);
    return channel_reg(channel, 'h0C);
  endfunction

  function automatic addr_t CH_PZ(input int unsigned channel);
    return channel_reg(channel, 'h10);
  endfunction

  function automatic addr_t CH_SPEC(input int unsigned channel);
    return channel_reg(channel, 'h14);
  endfunction

  // CH_MODE values keep ENABLE set, as flight software writes them
  localparam logic [31:0] BASELINE_SUB = 32'h4;
  localparam logic [31:0] FIXED = 32'h5;
  localparam logic [31:0] MODE_INVERT = 32'h2;
  localparam logic [31:0] DISABLED = 32'h0;

  function automatic logic [31:0] thr(input int lo, input int hi);
    return {16'(hi), 16'(lo)};
  endfunction

  function automatic logic [31:0] pair(input int unsigned hi_gain, input int unsigned lo_gain);
    return {23'h0, 1'b1, 4'(lo_gain), 4'(hi_gain)};
  endfunction

  function automatic logic [31:0] qual(input int unsigned rise, input int unsigned fall);
    return {16'h0, 8'(fall), 8'(rise)};
  endfunction

  function automatic logic [31:0] filter(input int unsigned fast_shift,
                                         input int unsigned baseline_shift,
                                         input int unsigned baseline_slew);
    return {16'(baseline_slew), 9'h0, 3'(baseline_shift), 2'h0, 2'(fast_shift)};
  endfunction

  function automatic logic [31:0] energy(input int unsigned peak_delay,
                                         input int unsigned pileup_guard,
                                         input int unsigned energy_shift);
    return {3'h0, 5'(energy_shift), 8'(pileup_guard), 6'h0, 10'(peak_delay)};
  endfunction

  function automatic logic [31:0] shape(input int unsigned rise, input int unsigned flat,
                                        input int unsigned pz_shift);
    return {12'h0, 4'(pz_shift), 8'(flat), 8'(rise)};
  endfunction

  function automatic logic [31:0] cfd(input int unsigned delay, input int unsigned fraction,
                                      input int unsigned window, input int unsigned arm);
    return {16'(arm), 8'(window), 1'b0, 3'(fraction), 4'(delay)};
  endfunction

  function automatic logic [31:0] veto(input int unsigned window, input bit discard);
    return {15'h0, discard, 6'h0, 10'(window)};
  endfunction

  function automatic logic [31:0] spec_bins(input int unsigned offset, input int unsigned shift);
    return {12'h0, 4'(shift), 16'(offset)};
  endfunction

  // reset values of the shadowed registers
  function automatic logic [31:0] reset_value(input addr_t addr);
    /* verilator no_inline_task */
    if (addr >= 12'h100 && addr < 12'h300) begin
      case (addr[4:0])
        5'h00:   return thr(40, 64);
        5'h04:   return 32'h4;
        5'h0C:   return shape(32, 16, 0);
        5'h14:   return spec_bins(0, 7);
        default: return 32'h0;
      endcase
    end
    case (addr)
      NORMAL_DEADTIME: return 450;
      SAT_HOLDOFF: return 7875;
      MAX_DURATION: return 15750;
      QUAL: return qual(12, 12);
      FILTER: return filter(2, 4, 16);
      ENERGY: return energy(40, 8, 6);
      CFD: return cfd(4, 4, 16, 512);
      PAIR_WINDOW: return 4;
      LINK_BUDGET: return 4500;
      BUDGET_BURST: return 64;
      MIN_RESERVE: return 16;
      SHARE: return 256;
      RAMP: return 6;
      LFSR_SEED: return 32'hACE1;
      ENG_PERIOD: return 1000;
      SPEC_PERIOD: return 1000;
      SPEC_MASK: return 32'hFFFF;
      SPEC_BUDGET: return 4500;
      SPEC_BURST: return 1024;
      SNAP_CAPTURE(1): return 1;
      SNAP_CAPTURE(2): return 2;
      SNAP_CAPTURE(3): return 3;
      SNAP_PRESCALE: return 1;
      SNAP_PRE: return 256;
      SNAP_LENGTH: return 1024;
      WAVE_BUDGET: return 4500;
      WAVE_BURST: return 1024;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit is_shadowed(input addr_t addr);
    if (addr[1:0] != 0) return 0;
    if (addr >= 12'h080 && addr <= 12'h0D4) return 1;
    if (addr >= 12'h0E0 && addr < 12'h100) return 1;
    if (addr >= 12'h100 && addr < 12'h300) return addr[4:0] <= 5'h14;
    if (addr >= 12'h300 && addr <= 12'h328) return 1;
    return 0;
  endfunction

  // counters
  localparam int CountersPerChannel = 12;

  function automatic addr_t counter(input int unsigned channel, input int unsigned index);
    return addr_t'(12'h400 + 12'h40 * channel + 4 * index);
  endfunction

  function automatic addr_t FLUX(input int unsigned channel);
    return counter(channel, 0);
  endfunction

  function automatic addr_t LOST(input int unsigned channel);
    return counter(channel, 1);
  endfunction

  function automatic addr_t SENT(input int unsigned channel);
    return counter(channel, 2);
  endfunction

  function automatic addr_t RESIDENT(input int unsigned channel);
    return counter(channel, 3);
  endfunction

  function automatic addr_t LIVE(input int unsigned channel);
    return counter(channel, 4);
  endfunction

  function automatic addr_t NORMAL(input int unsigned channel);
    return counter(channel, 5);
  endfunction

  function automatic addr_t ULTRAWIDE(input int unsigned channel);
    return counter(channel, 6);
  endfunction

  function automatic addr_t SATURATED(input int unsigned channel);
    return counter(channel, 7);
  endfunction

  function automatic addr_t PILEUP(input int unsigned channel);
    return counter(channel, 8);
  endfunction

  function automatic addr_t MERGED(input int unsigned channel);
    return counter(channel, 9);
  endfunction

  function automatic addr_t VETOED(input int unsigned channel);
    return counter(channel, 10);
  endfunction

  function automatic addr_t BASELINE(input int unsigned channel);
    return counter(channel, 11);
  endfunction

  function automatic string reg_name(input addr_t addr);
    /* verilator no_inline_task */
    case (addr)
      ID: return "ID";
      VERSION: return "VERSION";
      CTRL: return "CTRL";
      COMMIT: return "COMMIT";
      CMD: return "CMD";
      STATUS: return "STATUS";
      COMMIT_PENDING: return "COMMIT_PENDING";
      IRQ_STATUS: return "IRQ_STATUS";
      IRQ_MASK: return "IRQ_MASK";
      TIME_LOAD_HI: return "TIME_LOAD_HI";
      TIME_LOAD_LO: return "TIME_LOAD_LO";
      TIME_NOW_HI: return "TIME_NOW_HI";
      TIME_NOW_LO: return "TIME_NOW_LO";
      PPS_PERIOD: return "PPS_PERIOD";
      ERROR_COUNTS: return "ERROR_COUNTS";
      LANE_STATUS: return "LANE_STATUS";
      CONFIG_CORRECTIONS: return "CONFIG_CORRECTIONS";
      SPEC_OVERRUNS: return "SPEC_OVERRUNS";
      SPEC_ERRORS: return "SPEC_ERRORS";
      BURST_COUNT: return "BURST_COUNT";
      SNAP_CAPTURES: return "SNAP_CAPTURES";
      SNAP_MISSED: return "SNAP_MISSED";
      SNAP_ERRORS: return "SNAP_ERRORS";
      SNAP_CTRL: return "SNAP_CTRL";
      SNAP_TRIG_MASK: return "SNAP_TRIG_MASK";
      SNAP_PRESCALE: return "SNAP_PRESCALE";
      SNAP_PRE: return "SNAP_PRE";
      SNAP_LENGTH: return "SNAP_LENGTH";
      WAVE_BUDGET: return "WAVE_BUDGET";
      WAVE_BURST: return "WAVE_BURST";
      NORMAL_DEADTIME: return "NORMAL_DEADTIME";
      SAT_HOLDOFF: return "SAT_HOLDOFF";
      MAX_DURATION: return "MAX_DURATION";
      QUAL: return "QUAL";
      FILTER: return "FILTER";
      ENERGY: return "ENERGY";
      CFD: return "CFD";
      VETO: return "VETO";
      CPD_MASK: return "CPD_MASK";
      PAIR_WINDOW: return "PAIR_WINDOW";
      LINK_BUDGET: return "LINK_BUDGET";
      BUDGET_BURST: return "BUDGET_BURST";
      MIN_RESERVE: return "MIN_RESERVE";
      SHARE: return "SHARE";
      RAMP: return "RAMP";
      LFSR_SEED: return "LFSR_SEED";
      ENG_PERIOD: return "ENG_PERIOD";
      SPEC_CTRL: return "SPEC_CTRL";
      SPEC_PERIOD: return "SPEC_PERIOD";
      SPEC_MASK: return "SPEC_MASK";
      SPEC_BUDGET: return "SPEC_BUDGET";
      SPEC_BURST: return "SPEC_BURST";
      default: ;
    endcase
    if (addr >= 12'h300 && addr < 12'h310) return $sformatf("SNAP_CAPTURE(%0d)", addr[3:2]);
    if (addr >= 12'h100 && addr < 12'h300 && addr[4:0] == 5'h14) begin
      return $sformatf("CH_SPEC(%0d)", (addr - 12'h100) / 12'h20);
    end
    if (addr >= 12'h100 && addr < 12'h300) begin
      return $sformatf("channel %0d register +%02h", (addr - 12'h100) / 12'h20, addr[4:0]);
    end
    if (addr >= 12'h400 && addr < 12'h800) begin
      return $sformatf("channel %0d counter %0d", (addr - 12'h400) / 12'h40, addr[5:0] / 4);
    end
    return $sformatf("address %03h", addr);
  endfunction

  // packets
  localparam logic [1:0] CLASS_NORMAL = 2'd0;
  localparam logic [1:0] CLASS_ULTRAWIDE = 2'd1;
  localparam logic [1:0] CLASS_SATURATED = 2'd2;

  localparam logic [2:0] PACKET_CARRY = 3'd0;
  localparam logic [2:0] PACKET_PPS = 3'd1;
  localparam logic [2:0] PACKET_UTC = 3'd2;
  localparam logic [2:0] PACKET_ENG = 3'd3;
  localparam logic [2:0] PACKET_SPEC = 3'd4;
  localparam logic [2:0] PACKET_BURST = 3'd5;
  localparam logic [2:0] PACKET_WAVE = 3'd6;

  localparam int EngWords = 189;
  localparam int EventWords = 2;
  localparam int SpecWords = 517;
  localparam int SpecBins = 512;
  localparam int SpecFirstBin = 4;
  localparam int SpecStatusWord = 516;
  localparam int WaveHeadWords = 4;
  localparam int WaveMaxWords = 517;

  // spectrum bins outside the energy map
  localparam int SpecBinUnderflow = 0;
  localparam int SpecBinOverflow = 509;
  localparam int SpecBinUltrawide = 510;
  localparam int SpecBinSaturated = 511;
  localparam int SpecEnergyBins = 508;
  localparam int EngCountersFirst = 3;
  localparam int EngCountersPerChannel = 11;

  function automatic bit is_event_packet(input logic [31:0] header);
    return header[31];
  endfunction

  function automatic logic [2:0] packet_type(input logic [31:0] header);
    return header[28:26];
  endfunction

  function automatic bit is_time_packet(input logic [31:0] header);
    return !header[31] &&
        (packet_type(header) <= PACKET_UTC || packet_type(header) == PACKET_BURST);
  endfunction

  function automatic bit is_carry_packet(input logic [31:0] header);
    return !header[31] && packet_type(header) == PACKET_CARRY;
  endfunction

  function automatic bit is_eng_packet(input logic [31:0] header);
    return !header[31] && packet_type(header) == PACKET_ENG;
  endfunction

  function automatic bit is_spec_packet(input logic [31:0] header);
    return !header[31] && packet_type(header) == PACKET_SPEC;
  endfunction

  function automatic bit is_wave_packet(input logic [31:0] header);
    return !header[31] && packet_type(header) == PACKET_WAVE;
  endfunction

  function automatic bit packet_type_known(input logic [31:0] header);
    return header[31] || packet_type(header) <= PACKET_WAVE;
  endfunction

  function automatic logic [1:0] packet_instance(input logic [31:0] header);
    return header[30:29];
  endfunction

  function automatic int packet_words(input logic [31:0] header);
    if (header[31]) return EventWords;
    case (packet_type(
        header
    ))
      PACKET_CARRY: return 1;
      PACKET_PPS: return 3;
      PACKET_UTC: return 3;
      PACKET_ENG: return EngWords;
      PACKET_SPEC: return SpecWords;
      PACKET_BURST: return 3;
      default: return -1;
    endcase
  endfunction

  // A waveform packet's length follows from LENGTH in its word 3.
  function automatic int wave_words(input logic [31:0] word3);
    return WaveHeadWords + int'(word3[26:16]) / 2 + 1;
  endfunction

  // waveform packet fields
  function automatic int wave_source(input logic [31:0] header);
    return int'(header[25:24]);
  endfunction

  function automatic int wave_tap(input logic [31:0] header);
    return int'(header[23:22]);
  endfunction

  function automatic int wave_capture(input logic [31:0] header);
    return int'(header[21:20]);
  endfunction

  function automatic int wave_channel(input logic [31:0] header);
    return int'(header[19:16]);
  endfunction

  function automatic logic [15:0] wave_sequence(input logic [31:0] header);
    return header[15:0];
  endfunction

  function automatic logic [47:0] wave_reference(input logic [31:0] word1,
                                                 input logic [31:0] word2);
    return {word1[15:0], word2};
  endfunction

  function automatic int wave_length(input logic [31:0] word3);
    return int'(word3[26:16]);
  endfunction

  function automatic int wave_pre_used(input logic [31:0] word3);
    return int'(word3[9:0]);
  endfunction

  // event word 0
  function automatic int event_channel(input logic [31:0] header);
    return int'(header[28:25]);
  endfunction

  function automatic logic [1:0] event_class_of(input logic [31:0] header);
    return header[24:23];
  endfunction

  function automatic logic [5:0] event_flags(input logic [31:0] header);
    return header[22:17];
  endfunction

  function automatic bit event_piled_up(input logic [31:0] header);
    return header[22];
  endfunction

  function automatic bit event_paired(input logic [31:0] header);
    return header[21];
  endfunction

  function automatic bit event_gain_low(input logic [31:0] header);
    return header[20];
  endfunction

  function automatic bit event_veto(input logic [31:0] header);
    return header[19];
  endfunction

  function automatic bit event_no_cfd(input logic [31:0] header);
    return header[18];
  endfunction

  function automatic bit event_forced(input logic [31:0] header);
    return header[17];
  endfunction

  function automatic logic [16:0] event_payload(input logic [31:0] header);
    return header[16:0];
  endfunction

  function automatic int unsigned event_duration(input logic [31:0] header);
    return int'(header[9:0]);
  endfunction

  function automatic int unsigned duration_field(input int unsigned samples);
    return (samples >> 4) > 1023 ? 1023 : samples >> 4;
  endfunction

  // event word 1
  function automatic logic [3:0] event_stime_lsb(input logic [31:0] body);
    return body[31:28];
  endfunction

  function automatic logic [23:0] event_ptime(input logic [31:0] body);
    return body[27:4];
  endfunction

  function automatic logic [3:0] event_fraction(input logic [31:0] body);
    return body[3:0];
  endfunction

  // time packets
  function automatic logic [23:0] header_stime(input logic [31:0] header);
    return header[23:0];
  endfunction

  function automatic bit carry_load(input logic [31:0] header);
    return header[25];
  endfunction

  function automatic logic [23:0] time_ptime(input logic [31:0] word);
    return word[27:4];
  endfunction

  function automatic logic [3:0] time_fraction(input logic [31:0] word);
    return word[3:0];
  endfunction

  function automatic bit is_burst_packet(input logic [31:0] header);
    return !header[31] && packet_type(header) == PACKET_BURST;
  endfunction

  // burst packet word 2
  function automatic logic [7:0] burst_number(input logic [31:0] word);
    return word[7:0];
  endfunction

  function automatic logic [3:0] burst_level(input logic [31:0] word);
    return word[11:8];
  endfunction

  function automatic logic [1:0] burst_range(input logic [31:0] word);
    return word[13:12];
  endfunction

  function automatic logic [3:0] burst_instances(input logic [31:0] word);
    return word[19:16];
  endfunction

  // engineering packet
  function automatic int eng_counter_word(input int channel, input int index);
    return EngCountersFirst + EngCountersPerChannel * channel + index;
  endfunction

  // spectrum packet
  function automatic int spec_channel(input logic [31:0] header);
    return int'(header[19:16]);
  endfunction

  function automatic logic [47:0] spec_start_time(input logic [31:0] header,
                                                  input logic [31:0] low);
    return {header[15:0], low};
  endfunction

  function automatic logic [15:0] spec_sequence(input logic [31:0] status);
    return status[31:16];
  endfunction

  function automatic bit spec_extended(input logic [31:0] status);
    return status[2];
  endfunction

  function automatic bit spec_uncorrectable(input logic [31:0] status);
    return status[1];
  endfunction

  function automatic bit spec_settings(input logic [31:0] status);
    return status[0];
  endfunction

  // Bin of a report from its class and NORMAL energy, with the channel's CH_SPEC
  function automatic int spec_bin_of(input logic [1:0] event_class, input int unsigned energy,
                                     input logic [31:0] bin_map);
    int unsigned offset;
    int unsigned shift;
    int unsigned value;
    offset = bin_map[15:0];
    shift  = bin_map[19:16];
    if (event_class == CLASS_ULTRAWIDE) return SpecBinUltrawide;
    if (event_class == CLASS_SATURATED) return SpecBinSaturated;
    if (energy < offset) return SpecBinUnderflow;
    value = (energy - offset) >> shift;
    if (value >= SpecEnergyBins) return SpecBinOverflow;
    return 1 + int'(value);
  endfunction

endpackage
