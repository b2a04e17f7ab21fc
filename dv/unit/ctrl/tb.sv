// Control unit test against a cycle model of the register map and the commit
module tb;
  import hdq_pkg::*;

  localparam longint unsigned TimeoutCycles = 64'(COMMIT_TIMEOUT_SAMPLES) * CYCLES_PER_SAMPLE;
  localparam int unsigned WordCount = 1024;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  // Design under test
  hdq_apb_req_t                      apb_req;
  hdq_apb_rsp_t                      apb_rsp;
  hdq_status_t                       status;
  hdq_ch_status_t [   NUM_LANES-1:0] lane_status;
  logic           [  TIME_WIDTH-1:0] time_now;
  logic           [            31:0] pps_period;
  hdq_snap_status_t                  snap_status;
  hdq_snap_cmd_t                     snap_cmd;
  hdq_snap_prescale_t                snap_prescale;
  hdq_cnt_req_t                      cnt_req;
  hdq_cnt_rsp_t                      cnt_rsp;
  hdq_cfg_t                          cfg;
  hdq_command_t                      command;
  logic           [NUM_CHANNELS-1:0] ch_restart;
  logic           [NUM_CHANNELS-1:0] force_apply;
  logic           [NUM_CHANNELS-1:0] settings_take;
  logic                              feed_change;
  logic                              irq;

  hdq_ctrl #(
      .apb_req_t(hdq_apb_req_t),
      .apb_rsp_t(hdq_apb_rsp_t)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_req      (apb_req),
      .apb_rsp      (apb_rsp),
      .status       (status),
      .lane_status  (lane_status),
      .time_now     (time_now),
      .pps_period   (pps_period),
      .snap_status  (snap_status),
      .cnt_req      (cnt_req),
      .cnt_rsp      (cnt_rsp),
      .cfg          (cfg),
      .command      (command),
      .snap_cmd     (snap_cmd),
      .snap_prescale(snap_prescale),
      .ch_restart   (ch_restart),
      .force_apply  (force_apply),
      .settings_take(settings_take),
      .feed_change  (feed_change),
      .irq          (irq)
  );

  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register map as the specification gives it
  // ---------------------------------------------------------------------------
  typedef enum int {
    K_NONE,
    K_RO,
    K_RW,
    K_WO,
    K_W1C,
    K_SHADOW,
    K_REMOTE
  } kind_e;

  function automatic bit is_channel_reg(input int unsigned addr);
    return addr >= 'h100 && addr < 'h300 && (addr & 'h1F) <= 'h14 && addr % 4 == 0;
  endfunction

  function automatic bit is_snap_reg(input int unsigned addr);
    return addr >= 'h300 && addr <= 'h328 && addr % 4 == 0;
  endfunction

  function automatic kind_e kind_of(input int unsigned addr);
    if (addr % 4 != 0 || addr > 'hFFF) return K_NONE;
    if (addr >= 'h400 && addr < 'h800) return ((addr & 'h3F) <= 'h2C) ? K_REMOTE : K_NONE;
    if (is_channel_reg(addr) || is_snap_reg(addr)) return K_SHADOW;
    if (addr >= 'h080 && addr <= 'h0D4) return K_SHADOW;
    if (addr >= 'h0E0 && addr <= 'h0FC) return K_SHADOW;
    if (addr >= 'h040 && addr <= 'h04C) return K_RO;
    case (addr)
      'h000, 'h004, 'h014, 'h018, 'h02C, 'h030, 'h034, 'h03C, 'h054, 'h058, 'h05C, 'h060,
          'h064, 'h068, 'h06C:
      return K_RO;
      'h008, 'h020, 'h024, 'h028: return K_RW;
      'h00C, 'h010: return K_WO;
      'h01C: return K_W1C;
      'h038: return K_REMOTE;
      default: return K_NONE;
    endcase
  endfunction

  function automatic bit [31:0] field_mask(input int unsigned addr);
    if (is_channel_reg(addr)) begin
      case (addr & 'h1F)
        'h00: return 32'hFFFF_FFFF;
        'h04: return 32'h7;
        'h08: return 32'h3FFF;
        'h0C: return 32'hF_FFFF;
        'h14: return 32'hF_FFFF;
        default: return 32'hFFFF;
      endcase
    end
    if (addr >= 'h0E0 && addr <= 'h0FC) return 32'h1FF;
    if (addr >= 'h300 && addr <= 'h30C) return 32'h10F;
    case (addr)
      'h008: return 32'h1F1;
      'h01C, 'h020: return 32'h3FFF;
      'h310: return 32'h133;
      'h314, 'h318, 'h324, 'h328: return 32'hFFFF;
      'h31C: return 32'h3FF;
      'h320: return 32'h7FF;
      'h024, 'h028: return 32'hFF_FFFF;
      'h080, 'h084, 'h088, 'h08C: return 32'hFFFF;
      'h090: return 32'hFFFF_0073;
      'h094: return 32'h1FFF_03FF;
      'h098: return 32'hFFFF_FF7F;
      'h09C: return 32'h1_03FF;
      'h0A0, 'h0A8, 'h0AC, 'h0BC: return 32'hFFFF;
      'h0A4: return 32'hFF;
      'h0B0: return 32'h1FF;
      'h0B4: return 32'hFFF;
      'h0B8: return 32'hF;
      'h0C0, 'h0C8: return 32'h3FF;
      'h0C4: return 32'h1;
      'h0CC, 'h0D0, 'h0D4: return 32'hFFFF;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit [31:0] reset_value(input int unsigned addr);
    if (is_channel_reg(addr)) begin
      case (addr & 'h1F)
        'h00: return {16'd64, 16'd40};
        'h04: return 32'h4;
        'h0C: return {12'd0, 4'd0, 8'd16, 8'd32};
        'h14: return {12'd0, 4'd7, 16'd0};
        default: return 32'h0;
      endcase
    end
    if (addr >= 'h300 && addr <= 'h30C) return (addr - 'h300) / 4;
    case (addr)
      'h318:   return 1;
      'h31C:   return 256;
      'h320:   return 1024;
      'h324:   return 4500;
      'h328:   return 1024;
      'h080:   return 450;
      'h084:   return 7875;
      'h088:   return 15750;
      'h08C:   return {16'd0, 8'd12, 8'd12};
      'h090:   return {16'd16, 9'd0, 3'd4, 2'd0, 2'd2};
      'h094:   return {3'd0, 5'd6, 8'd8, 6'd0, 10'd40};
      'h098:   return {16'd512, 8'd16, 1'b0, 3'd4, 4'd4};
      'h0A4:   return 4;
      'h0A8:   return 4500;
      'h0AC:   return 64;
      'h0B0:   return 16;
      'h0B4:   return 256;
      'h0B8:   return 6;
      'h0BC:   return 32'hACE1;
      'h0C0:   return 1000;
      'h0C8:   return 1000;
      'h0CC:   return 32'hFFFF;
      'h0D0:   return 4500;
      'h0D4:   return 1024;
      default: return 32'h0;
    endcase
  endfunction

  function automatic bit legal(input int unsigned addr, input bit [31:0] value);
    if (is_channel_reg(addr) && (addr & 'h1F) == 'h0C) begin
      return value[7:0] >= 1 && value[7:0] <= 128 && value[15:8] <= 128;
    end
    case (addr)
      'h080, 'h088: return value[15:0] >= 16;
      'h084, 'h0AC: return value[15:0] >= 1;
      'h08C: return value[7:0] >= 1 && value[15:8] >= 1;
      'h090: return value[6:4] >= 3 && value[6:4] <= 6;
      'h094: return value[9:0] >= 1;
      'h098: return value[3:0] >= 1 && value[6:4] >= 1;
      'h0A8: return value[15:0] <= 4500;
      'h0B0: return value[8:0] <= 256;
      'h0B8: return value[3:0] <= 12;
      'h0C0, 'h0C8: return value[9:0] >= 1 && value[9:0] <= 1000;
      'h0D0: return value[15:0] <= 4500;
      'h0D4: return value[15:0] >= 517;
      'h0A4: return value[7:0] <= 15;
      'h318: return value[15:0] >= 1;
      'h324: return value[15:0] <= 4500;
      'h328: return value[15:0] >= 517;
      default: return addr < 'h0E0 || addr >= 'h100 || pair_legal(addr, value);
    endcase
  endfunction

  function automatic bit [31:0] merge(input bit [31:0] old_value, input bit [31:0] new_value,
                                      input bit [3:0] strb);
    bit [31:0] result = old_value;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = new_value[8*b+:8];
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Model state
  // ---------------------------------------------------------------------------
  bit [31:0] m_shadow[WordCount];
  bit [31:0] m_pending_words[WordCount];
  hdq_ch_cfg_t m_active_ch[NUM_CHANNELS];
  hdq_sys_cfg_t m_active_sys;
  bit [NUM_CHANNELS-1:0] m_pending;
  longint unsigned m_commit_cycle;
  bit [NUM_CHANNELS-1:0] m_restart, m_force;
  bit m_done_pulse, m_forced_pulse;
  bit m_realign, m_flush, m_time_set;
  bit m_acq;
  bit [3:0] m_test_pattern;
  bit m_burst_enable;
  bit [13:0] m_irq_status, m_irq_mask;
  bit m_irq;
  bit [23:0] m_load_hi, m_load_lo, m_now_hi;
  bit [15:0] m_pattern[NUM_LANES];
  int unsigned m_stop_count;
  bit [NUM_CHANNELS-1:0] m_event_active;
  bit [NUM_LANES-1:0] m_align_prev;
  bit [15:0] m_spec_overruns, m_spec_corrected, m_spec_uncorrectable;
  hdq_spec_status_t m_spec_seen;
  bit [15:0] m_burst_count;
  bit m_burst_seen;
  bit m_feed_change;
  bit m_snap_arm, m_snap_force, m_snap_abort;
  bit [31:0] m_snap_captures, m_snap_missed;
  bit [15:0] m_snap_corrected, m_snap_uncorrectable;
  hdq_snap_status_t m_snap_seen;

  // An enabled pair names two channels that no other enabled pair of the shadow set names
  function automatic bit pair_legal(input int unsigned addr, input bit [31:0] value);
    bit [3:0] high = value[3:0];
    bit [3:0] low = value[7:4];
    if (!value[8]) return 1'b1;
    if (high == low) return 1'b0;
    for (int p = 0; p < NUM_PAIRS; p++) begin
      bit [31:0] other = m_shadow['h0E0/4+p];
      if ('h0E0 + 4 * p == addr || !other[8]) continue;
      if (other[3:0] == high || other[3:0] == low || other[7:4] == high || other[7:4] == low) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Triplicated words in the scrubber's order: shadow (the snapshot words after the
  // channels), pending, active. CH_SPEC has a shadow word only.
  localparam int unsigned ChannelWords = 6;
  localparam int unsigned PendingChannelWords = 5;
  localparam int unsigned LaneWords = 8;
  localparam int unsigned WordShadowChannel = 32;
  localparam int unsigned SnapWords = 11;
  localparam int unsigned WordShadowSnap = WordShadowChannel + NUM_CHANNELS * ChannelWords;
  localparam int unsigned WordPendingLane = WordShadowSnap + SnapWords;
  localparam int unsigned WordPendingChannel = WordPendingLane + LaneWords;
  localparam int unsigned WordActiveChannel = WordPendingChannel +
      NUM_CHANNELS * PendingChannelWords;
  localparam int unsigned WordActiveSystem = WordActiveChannel + NUM_CHANNELS;
  localparam int unsigned ScrubWords = WordActiveSystem + 1;
  localparam int unsigned ScrubPeriod = 244;

  bit [ScrubWords-1:0] m_upset;
  int unsigned m_scrub;
  bit [15:0] m_corrections;
  bit m_corrected_pulse;

  // Copy probes and the upset request, filled in below the model
  logic [ScrubWords-1:0] copies_agree;
  event inject_event;
  int unsigned inject_word, inject_copy, inject_bit;

  typedef struct {
    bit              busy;
    bit              write;
    int unsigned     addr;
    bit [31:0]       wdata;
    bit [3:0]        strb;
    bit              error;
    bit [31:0]       rdata;
    bit              remote;
    bit              decoded;
    bit              held;
    longint unsigned setup;
  } access_t;

  access_t m_access;

  // Remote answers given by the counter emulator, in order
  bit [31:0] remote_data[$];

  // Coverage of what the run went through
  int unsigned n_apply_idle, n_apply_force, n_restart, n_no_restart, n_commit, n_recommit;
  int unsigned n_force_late, n_force_over_idle;
  int unsigned n_done, n_error[K_REMOTE+1], n_range_error, n_time_set_error, n_time_set_ok;
  int unsigned n_remote, n_max_wait, n_resets_mid, n_irq_rise, n_clear, n_strobe_partial;
  int unsigned n_first_cycle;
  int unsigned n_upset_shadow, n_upset_pending, n_upset_active, n_corrected;
  int unsigned n_race_write, n_race_commit, n_race_take, n_saturated;
  int unsigned n_take_changed, n_take_same, n_force_changed, n_force_same, n_take_after_commit;
  int unsigned n_spec_overrun, n_spec_errors, n_spec_saturated;
  int unsigned n_burst, n_burst_saturated, n_feed_change, n_feed_same;
  int unsigned n_snap_refused, n_snap_commit, n_snap_cmd, n_snap_ready, n_snap_saturated;
  int unsigned n_snap_wrap, n_hold, n_hold_refused, n_commit_unheld;

  function automatic hdq_ch_cfg_t compose_channel(input int unsigned channel);
    hdq_ch_cfg_t c;
    int unsigned base = 'h100 + 'h20 * channel;
    bit [31:0] thr = m_pending_words[base/4];
    bit [31:0] mode = m_pending_words[base/4+1];
    bit [31:0] trim = m_pending_words[base/4+2];
    bit [31:0] shape = m_pending_words[base/4+3];
    bit [31:0] pz = m_pending_words[base/4+4];
    c.thr_lo = thr[15:0];
    c.thr_hi = thr[31:16];
    c.mode = trigger_mode_e'(mode[0]);
    c.invert = mode[1];
    c.enable = mode[2];
    c.trim = trim[13:0];
    c.rise = shape[7:0];
    c.flat = shape[15:8];
    c.pz_shift = shape[19:16];
    c.pz_m = pz[15:0];
    c.normal_deadtime = m_pending_words['h080/4][15:0];
    c.sat_holdoff = m_pending_words['h084/4][15:0];
    c.max_duration = m_pending_words['h088/4][15:0];
    c.rise_qual = m_pending_words['h08C/4][7:0];
    c.fall_qual = m_pending_words['h08C/4][15:8];
    c.fast_shift = m_pending_words['h090/4][1:0];
    c.baseline_shift = m_pending_words['h090/4][6:4];
    c.baseline_slew = m_pending_words['h090/4][31:16];
    c.peak_delay = m_pending_words['h094/4][9:0];
    c.pileup_guard = m_pending_words['h094/4][23:16];
    c.energy_shift = m_pending_words['h094/4][28:24];
    c.cfd_delay = m_pending_words['h098/4][3:0];
    c.cfd_fraction = m_pending_words['h098/4][6:4];
    c.cfd_window = m_pending_words['h098/4][15:8];
    c.cfd_arm = m_pending_words['h098/4][31:16];
    c.veto_window = m_pending_words['h09C/4][9:0];
    return c;
  endfunction

  // A COMMIT of these changes which reports the burst feed counts, or their bins
  function automatic bit feed_settings_differ(input hdq_sys_cfg_t next, input hdq_sys_cfg_t now);
    return next.cpd_mask != now.cpd_mask || next.veto_discard != now.veto_discard ||
        next.pair_window != now.pair_window || next.pairs != now.pairs ||
        next.spec.bin_map != now.spec.bin_map;
  endfunction

  function automatic hdq_sys_cfg_t compose_system();
    hdq_sys_cfg_t s;
    s.cpd_mask = m_shadow['h0A0/4][15:0];
    s.veto_discard = m_shadow['h09C/4][16];
    s.pair_window = m_shadow['h0A4/4][7:0];
    for (int p = 0; p < NUM_PAIRS; p++) begin
      s.pairs[p].hi_gain = m_shadow['h0E0/4+p][3:0];
      s.pairs[p].lo_gain = m_shadow['h0E0/4+p][7:4];
      s.pairs[p].enable  = m_shadow['h0E0/4+p][8];
    end
    s.link_budget = m_shadow['h0A8/4][15:0];
    s.budget_burst = m_shadow['h0AC/4][15:0];
    s.min_reserve = m_shadow['h0B0/4][8:0];
    s.share = m_shadow['h0B4/4][11:0];
    s.ramp = m_shadow['h0B8/4][3:0];
    s.lfsr_seed = m_shadow['h0BC/4][15:0];
    s.eng_period_ms = m_shadow['h0C0/4][9:0];
    s.spec.enable = m_shadow['h0C4/4][0];
    s.spec.period_ms = m_shadow['h0C8/4][9:0];
    s.spec.mask = m_shadow['h0CC/4][15:0];
    s.spec.budget = m_shadow['h0D0/4][15:0];
    s.spec.burst = m_shadow['h0D4/4][15:0];
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      s.spec.bin_map[ch].offset = m_shadow[('h114+'h20*ch)/4][15:0];
      s.spec.bin_map[ch].shift  = m_shadow[('h114+'h20*ch)/4][19:16];
    end
    s.snap.mode = snap_mode_e'(m_shadow['h310/4][1:0]);
    s.snap.tap = snap_tap_e'(m_shadow['h310/4][5:4]);
    s.snap.burst_source = m_shadow['h310/4][8];
    s.snap.trig_mask = m_shadow['h314/4][15:0];
    s.snap.prescale = m_shadow['h318/4][15:0];
    s.snap.pre = m_shadow['h31C/4][9:0];
    s.snap.length = m_shadow['h320/4][10:0];
    s.snap.budget = m_shadow['h324/4][15:0];
    s.snap.burst = m_shadow['h328/4][15:0];
    for (int c = 0; c < SNAP_CHANNELS; c++) begin
      s.snap.capture[c].channel = m_shadow['h300/4+c][3:0];
      s.snap.capture[c].enable  = m_shadow['h300/4+c][8];
    end
    return s;
  endfunction

  // The record rules that a COMMIT checks on the snapshot shadow set
  function automatic bit snap_commit_legal();
    int unsigned length = m_shadow['h320/4][10:0];
    int unsigned pre = m_shadow['h31C/4][9:0];
    int unsigned mode = m_shadow['h310/4][1:0];
    bit any_capture = 0;
    for (int c = 0; c < SNAP_CHANNELS; c++) any_capture |= m_shadow['h300/4+c][8];
    return length % 2 == 0 && length >= 2 && length <= 1024 && pre <= 512 && pre <= length &&
        mode != 3 && (mode == 0 || any_capture);
  endfunction

  function automatic bit front_end_differs(input hdq_ch_cfg_t a, input hdq_ch_cfg_t b);
    return a.enable != b.enable || a.mode != b.mode || a.invert != b.invert ||
        a.trim != b.trim || a.rise != b.rise || a.flat != b.flat || a.pz_m != b.pz_m ||
        a.pz_shift != b.pz_shift || a.fast_shift != b.fast_shift ||
        a.baseline_shift != b.baseline_shift || a.baseline_slew != b.baseline_slew;
  endfunction

  function automatic void model_reset();
    for (int w = 0; w < WordCount; w++) begin
      m_shadow[w] = reset_value(w * 4);
      m_pending_words[w] = m_shadow[w];
    end
    for (int ch = 0; ch < NUM_CHANNELS; ch++) m_active_ch[ch] = compose_channel(ch);
    m_active_sys = compose_system();
    m_pending = '0;
    m_commit_cycle = 0;
    m_restart = '0;
    m_force = '0;
    m_done_pulse = 0;
    m_forced_pulse = 0;
    m_realign = 0;
    m_flush = 0;
    m_time_set = 0;
    m_acq = 0;
    m_test_pattern = '0;
    m_burst_enable = 0;
    m_irq_status = '0;
    m_irq_mask = '0;
    m_irq = 0;
    m_load_hi = '0;
    m_load_lo = '0;
    m_now_hi = '0;
    foreach (m_pattern[lane]) m_pattern[lane] = '0;
    m_stop_count = 0;
    m_event_active = '0;
    m_align_prev = '0;
    m_spec_overruns = '0;
    m_spec_corrected = '0;
    m_spec_uncorrectable = '0;
    m_spec_seen = '0;
    m_burst_count = '0;
    m_burst_seen = 0;
    m_feed_change = 0;
    m_snap_arm = 0;
    m_snap_force = 0;
    m_snap_abort = 0;
    m_snap_captures = '0;
    m_snap_missed = '0;
    m_snap_corrected = '0;
    m_snap_uncorrectable = '0;
    m_snap_seen = '0;
    m_access = '{default: 0};
    m_upset = '0;
    m_scrub = 0;
    m_corrections = '0;
    m_corrected_pulse = 0;
    remote_data.delete();
  endfunction

  function automatic bit [15:0] saturate16(input bit [15:0] count, input int unsigned increment);
    if (count + increment > 16'hFFFF) begin
      n_spec_saturated++;
      return 16'hFFFF;
    end
    return 16'(count + increment);
  endfunction

  function automatic bit model_stopped();
    return m_stop_count >= 64;
  endfunction

  // Value of a register as a read in the setup phase returns it
  function automatic bit [31:0] read_value(input int unsigned addr);
    if (kind_of(addr) == K_SHADOW) return m_shadow[addr/4];
    if (addr >= 'h040 && addr <= 'h04C) return 32'(m_pattern[(addr-'h040)/4]);
    case (addr)
      'h000: return 32'h4844_5141;
      'h004: return 32'h0001_0300;
      'h008: return {23'd0, m_burst_enable, m_test_pattern, 3'd0, m_acq};
      'h014:
      return {
        22'd0,
        snap_status.sending,
        snap_status.filling,
        snap_status.armed,
        status.spec.readout_busy,
        status.spec.integrating,
        m_pending != 0,
        status.flush_busy,
        status.buffer_ready,
        model_stopped(),
        &status.lane_locked
      };
      'h018: return 32'(m_pending);
      'h01C: return 32'(m_irq_status);
      'h020: return 32'(m_irq_mask);
      'h024: return 32'(m_load_hi);
      'h028: return 32'(m_load_lo);
      'h02C: return 32'(m_now_hi);
      'h030: return 32'(time_now[23:0]);
      'h034: return pps_period;
      'h03C: return {24'd0, status.align_error, status.lane_locked};
      'h054: return 32'(m_corrections);
      'h058: return 32'(m_spec_overruns);
      'h05C: return {m_spec_uncorrectable, m_spec_corrected};
      'h060: return 32'(m_burst_count);
      'h064: return m_snap_captures;
      'h068: return m_snap_missed;
      'h06C: return {m_snap_uncorrectable, m_snap_corrected};
      default: return 32'h0;
    endcase
  endfunction

  // Compares the outputs of this cycle, then steps the model to the next cycle
  task automatic model_step();
    bit [NUM_CHANNELS-1:0] idle_seen, slot_seen, apply_idle, apply_force, take_expected;
    bit commit_now, timed_out, first_timed_out;
    bit [13:0] irq_set, irq_clear;
    bit [ScrubWords-1:0] loaded;
    bit [31:0] clear_bits;
    bit [3:0] test_pattern_next;
    bit stopped_now;
    hdq_ch_cfg_t next_ch;
    bit irq_next;

    if (!rst_n) begin
      if (apb_rsp.pready !== 1'b0) fail("PREADY high in reset");
      model_reset();
      return;
    end

    // Copies agree wherever no upset is outstanding, and the scrubber is where the order
    // puts it
    for (int word = 0; word < ScrubWords; word++) begin
      if (copies_agree[word] !== !m_upset[word]) begin
        fail($sformatf(
             "word %0d: copies agree %0d with upset %0d", word, copies_agree[word], m_upset[word]));
      end
    end
    if (int'(dut.u_config.u_scrub.index) != m_scrub) begin
      fail($sformatf("scrubber at word %0d, expected %0d", dut.u_config.u_scrub.index, m_scrub));
    end

    // Outputs of this cycle
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (cfg.ch[ch] !== m_active_ch[ch]) begin
        fail($sformatf("cfg.ch[%0d] %h, expected %h", ch, cfg.ch[ch], m_active_ch[ch]));
      end
    end
    if (cfg.sys !== m_active_sys) begin
      fail($sformatf("cfg.sys %h, expected %h", cfg.sys, m_active_sys));
    end
    if (ch_restart !== m_restart) begin
      fail($sformatf("ch_restart %h, expected %h", ch_restart, m_restart));
    end
    if (force_apply !== m_force) begin
      fail($sformatf("force_apply %h, expected %h", force_apply, m_force));
    end
    if (command.acq_enable !== m_acq || command.test_pattern !== m_test_pattern ||
        command.burst_enable !== m_burst_enable ||
        command.realign !== m_realign || command.flush !== m_flush ||
        command.time_set !== m_time_set || command.time_load !== {m_load_hi, m_load_lo}) begin
      fail($sformatf(
           "command %h, expected acq %0d tp %h realign %0d flush %0d time_set %0d",
           command,
           m_acq,
           m_test_pattern,
           m_realign,
           m_flush,
           m_time_set
           ));
    end
    if (snap_cmd.arm !== m_snap_arm || snap_cmd.force_record !== m_snap_force ||
        snap_cmd.abort_record !== m_snap_abort) begin
      fail($sformatf("snapshot command %b, expected arm %0d force %0d abort %0d", snap_cmd,
                     m_snap_arm, m_snap_force, m_snap_abort));
    end
    // The snapshot unit's start pulse follows the setup phase of a held COMMIT, with the shadow
    // SNAP_PRESCALE
    if (snap_prescale.start !== (m_access.busy && m_access.held && cycle == m_access.setup + 1))
    begin
      fail($sformatf(
           "prescale start %0d in a cycle %0d after the setup phase of %03h",
           snap_prescale.start,
           cycle - m_access.setup,
           m_access.addr
           ));
    end
    if (snap_prescale.start === 1'b1 && snap_prescale.value !== m_shadow['h318/4][15:0]) begin
      fail($sformatf(
           "prescale start with %0d, expected %0d", snap_prescale.value, m_shadow['h318/4][15:0]));
    end
    if (irq !== m_irq) fail($sformatf("irq %0d, expected %0d", irq, m_irq));
    if (feed_change !== m_feed_change) begin
      fail($sformatf("feed_change %0d, expected %0d", feed_change, m_feed_change));
    end

    irq_next = (m_irq_status & m_irq_mask) != 0;

    // APB: decode a new access, or check its completion
    commit_now = 0;
    irq_clear = '0;
    loaded = '0;
    test_pattern_next = m_test_pattern;
    m_realign = 0;
    m_flush = 0;
    m_time_set = 0;
    m_snap_arm = 0;
    m_snap_force = 0;
    m_snap_abort = 0;

    if (apb_rsp.pready === 1'b1) begin
      if (!m_access.busy) begin
        fail("PREADY without an access");
      end else begin
        longint unsigned waits = cycle - m_access.setup - 1;
        // A COMMIT that changes SNAP_PRESCALE is held before its one wait state
        longint unsigned waits_due = m_access.held ? SNAP_PRESCALE_HOLD_CYCLES + 1 : 1;
        if (!m_access.remote && waits != waits_due) begin
          fail($sformatf(
               "register access at %03h took %0d wait states, expected %0d",
               m_access.addr,
               waits,
               waits_due
               ));
        end
        if (m_access.held && m_access.error) n_hold_refused++;
        if (m_access.remote) begin
          if (waits > 4) fail($sformatf("counter read took %0d wait states", waits));
          if (waits == 4) n_max_wait++;
          if (remote_data.size() == 0) begin
            fail("counter read completed without an answer");
          end else begin
            m_access.rdata = remote_data.pop_front();
          end
        end
        if (apb_rsp.pslverr !== m_access.error) begin
          fail($sformatf(
               "PSLVERR %0d at %03h (write %0d data %h strb %h), expected %0d",
               apb_rsp.pslverr,
               m_access.addr,
               m_access.write,
               m_access.wdata,
               m_access.strb,
               m_access.error
               ));
        end
        if (!m_access.write && !m_access.error && apb_rsp.prdata !== m_access.rdata) begin
          fail($sformatf(
               "read of %03h gave %h, expected %h", m_access.addr, apb_rsp.prdata, m_access.rdata));
        end

        // Write effects, seen from the next cycle
        if (m_access.write && !m_access.error) begin
          int unsigned a = m_access.addr;
          bit [31:0] d = m_access.wdata;
          bit [3:0] s = m_access.strb;
          case (kind_of(
              a
          ))
            K_SHADOW: begin
              m_shadow[a/4] = merge(m_shadow[a/4], d, s) & field_mask(a);
              loaded[shadow_word(a)] = 1;
            end
            K_RW: begin
              bit [31:0] v = merge(read_value(a), d, s) & field_mask(a);
              case (a)
                'h008: begin
                  test_pattern_next = v[7:4];
                  m_acq = v[0];
                  m_burst_enable = v[8];
                end
                'h020:   m_irq_mask = v[13:0];
                'h024:   m_load_hi = v[23:0];
                'h028:   m_load_lo = v[23:0];
                default: ;
              endcase
            end
            K_W1C: begin
              clear_bits = merge(0, d, s);
              irq_clear  = clear_bits[13:0];
            end
            K_WO: begin
              if (a == 'h00C && s[0] && d[0]) commit_now = 1;
              if (a == 'h010 && s[0]) begin
                m_realign = d[0];
                m_flush = d[1];
                m_time_set = d[2];
                m_snap_arm = d[3];
                m_snap_force = d[4];
                m_snap_abort = d[5];
                if (d[5:3] != 0) n_snap_cmd++;
              end
            end
            default: ;
          endcase
        end
        m_access.busy = 0;
      end
    end else if (m_access.busy && !m_access.decoded) begin
      // Register accesses are decoded in the first access cycle
      int unsigned a = m_access.addr;
      kind_e k = kind_of(a);
      m_access.decoded = 1;
      if (cycle != m_access.setup + 1) fail("decode cycle lost");
      if (k == K_NONE) begin
        m_access.error = 1;
      end else if (m_access.write) begin
        if (k == K_RO || k == K_REMOTE) begin
          m_access.error = 1;
        end else if (k == K_SHADOW) begin
          m_access.error =
              !legal(a, merge(m_shadow[a/4], m_access.wdata, m_access.strb) & field_mask(a));
          if (m_access.error) n_range_error++;
        end else if (a == 'h010 && m_access.strb[0] && m_access.wdata[2]) begin
          m_access.error = !model_stopped();
          if (m_access.error) n_time_set_error++;
          else n_time_set_ok++;
        end else if (a == 'h00C && m_access.strb[0] && m_access.wdata[0]) begin
          m_access.error = !snap_commit_legal();
          if (m_access.error) n_snap_refused++;
        end
        if (m_access.strb != 4'hF && m_access.strb != 0) n_strobe_partial++;
      end else if (k != K_WO) begin
        m_access.rdata = read_value(a);
        if (a == 'h030) m_now_hi = time_now[47:24];
      end
      if (m_access.error) n_error[k]++;
    end else if (apb_req.psel && !m_access.busy) begin
      int unsigned a = apb_req.paddr;
      m_access.busy    = 1;
      m_access.write   = apb_req.pwrite;
      m_access.addr    = a;
      m_access.wdata   = apb_req.pwdata;
      m_access.strb    = apb_req.pstrb;
      m_access.setup   = cycle;
      m_access.remote  = !apb_req.pwrite && kind_of(a) == K_REMOTE;
      m_access.decoded = m_access.remote;
      m_access.error   = 0;
      m_access.rdata   = 0;
      m_access.held    = apb_req.pwrite && a == 'h00C && apb_req.pstrb[0] && apb_req.pwdata[0] &&
          m_shadow['h318/4][15:0] != m_active_sys.snap.prescale;
      if (m_access.remote) n_remote++;
      if (m_access.held) n_hold++;
      else if (apb_req.pwrite && a == 'h00C && apb_req.pstrb[0] && apb_req.pwdata[0]) begin
        n_commit_unheld++;
      end
    end

    // Commit and apply
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      slot_seen[lane*NUM_SLOTS+lane_status[lane].slot] = 1;
      if (lane_status[lane].valid && lane_status[lane].idle) begin
        idle_seen[lane*NUM_SLOTS+lane_status[lane].slot] = 1;
      end
    end
    // After the time-out each pending channel is forced at its own slot's status, valid
    // or not. Only the first timed-out cycle still takes an idle status normally.
    timed_out = m_pending != 0 && cycle >= m_commit_cycle + TimeoutCycles;
    first_timed_out = cycle == m_commit_cycle + TimeoutCycles;
    apply_idle = (commit_now || (timed_out && !first_timed_out)) ? '0 : m_pending & idle_seen;
    apply_force = (commit_now || !timed_out) ? '0 :
        m_pending & slot_seen & ~(first_timed_out ? idle_seen : '0);
    if (apply_force != 0 && !first_timed_out) n_force_late++;
    if ((apply_force & idle_seen) != 0) n_force_over_idle++;

    // A take that changes any lane setting pulses settings_take in the cycle of the take
    m_restart = '0;
    take_expected = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (apply_idle[ch] || apply_force[ch]) begin
        next_ch = compose_channel(ch);
        take_expected[ch] = next_ch != m_active_ch[ch];
        if (apply_force[ch]) begin
          if (take_expected[ch]) n_force_changed++;
          else n_force_same++;
        end else begin
          if (take_expected[ch]) n_take_changed++;
          else n_take_same++;
        end
        if (cycle == m_commit_cycle + 1) n_take_after_commit++;
        m_restart[ch] = apply_force[ch] || front_end_differs(next_ch, m_active_ch[ch]);
        if (apply_idle[ch]) begin
          n_apply_idle++;
          if (m_restart[ch]) n_restart++;
          else n_no_restart++;
        end
        m_active_ch[ch] = next_ch;
        loaded[WordActiveChannel+ch] = 1;
      end
    end
    m_force = apply_force;
    if (apply_force != 0) n_apply_force++;
    if (settings_take !== take_expected) begin
      fail($sformatf("settings_take %h, expected %h", settings_take, take_expected));
    end

    // Interrupt sources of this cycle
    irq_set = '0;
    irq_set[0] = (status.align_error & ~m_align_prev) != 0;
    irq_set[1] = status.pattern_error != 0;
    irq_set[2] = status.time_fifo_drops != 0;
    irq_set[3] = status.single_errors != '0;
    irq_set[4] = status.double_error;
    irq_set[5] = m_done_pulse;
    irq_set[6] = m_forced_pulse;
    irq_set[7] = status.eng_merged;
    irq_set[8] = m_corrected_pulse;
    irq_set[9] = status.spec.overrun;
    irq_set[10] = status.spec.corrected != 0;
    irq_set[11] = status.spec.uncorrectable != 0;
    irq_set[12] = m_burst_seen;
    irq_set[13] = m_snap_seen.ready;
    m_align_prev = status.align_error;

    m_done_pulse = m_pending != 0 && (apply_idle | apply_force) != 0 &&
        (m_pending & ~(apply_idle | apply_force)) == 0;
    m_forced_pulse = apply_force != 0;
    if (m_done_pulse) n_done++;

    m_feed_change = 0;
    if (commit_now) begin
      if (m_pending != 0) n_recommit++;
      n_commit++;
      m_pending_words = m_shadow;
      for (int word = WordPendingLane; word < WordActiveChannel; word++) loaded[word] = 1;
      loaded[WordActiveSystem] = 1;
      m_feed_change = feed_settings_differ(compose_system(), m_active_sys);
      if (m_feed_change) n_feed_change++;
      else n_feed_same++;
      if (compose_system().snap != m_active_sys.snap) n_snap_commit++;
      m_active_sys = compose_system();
      m_pending = '1;
      m_commit_cycle = cycle;
    end else begin
      m_pending &= ~(apply_idle | apply_force);
    end

    // Scrub of this cycle, which a load of the same word overrides
    m_corrected_pulse = m_upset[m_scrub] && !loaded[m_scrub];
    if (m_corrected_pulse) n_corrected++;
    if (m_upset[m_scrub] && loaded[m_scrub]) begin
      if (m_scrub < WordPendingLane) n_race_write++;
      else if (m_scrub >= WordActiveChannel && m_scrub < WordActiveSystem) n_race_take++;
      else n_race_commit++;
    end
    m_upset[m_scrub] = 0;
    m_upset &= ~loaded;
    m_scrub = (m_scrub + 1) % ScrubWords;
    if (irq_set[8]) begin
      if (m_corrections == 16'hFFFF) n_saturated++;
      else m_corrections++;
    end

    // Spectrum counts reach their registers two cycles after the status
    m_spec_overruns = saturate16(m_spec_overruns, m_spec_seen.overrun);
    m_spec_corrected = saturate16(m_spec_corrected, m_spec_seen.corrected);
    m_spec_uncorrectable = saturate16(m_spec_uncorrectable, m_spec_seen.uncorrectable);
    m_spec_seen = status.spec;
    if (status.spec.overrun) n_spec_overrun++;
    if (status.spec.corrected != 0 || status.spec.uncorrectable != 0) n_spec_errors++;

    // Burst triggers reach BURST_COUNT two cycles after the status, counted with or
    // without BURST_EN
    if (m_burst_seen) begin
      if (m_burst_count == 16'hFFFF) n_burst_saturated++;
      else m_burst_count++;
    end
    m_burst_seen = status.burst_trigger;
    if (status.burst_trigger) n_burst++;

    // Snapshot counts reach their registers two cycles after the status, as the others do.
    // The two candidate counts wrap and the error counts saturate.
    m_snap_captures += 32'(m_snap_seen.captured);
    m_snap_missed += 32'(m_snap_seen.missed);
    if (m_snap_seen.corrected) begin
      if (m_snap_corrected == 16'hFFFF) n_snap_saturated++;
      else m_snap_corrected++;
    end
    if (m_snap_seen.uncorrectable && m_snap_uncorrectable != 16'hFFFF) m_snap_uncorrectable++;
    if (m_snap_seen.ready) n_snap_ready++;
    m_snap_seen = snap_status;

    m_irq = irq_next;
    if ((irq_clear & m_irq_status) != 0) n_clear++;
    if ((irq_set & m_irq_mask & ~m_irq_status) != 0) n_irq_rise++;
    m_irq_status = (m_irq_status & ~irq_clear) | irq_set;

    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (test_pattern_next[lane] && !m_test_pattern[lane]) begin
        m_pattern[lane] = 0;
      end else if (status.pattern_error[lane] && m_pattern[lane] != 16'hFFFF) begin
        m_pattern[lane]++;
      end
    end
    m_test_pattern = test_pattern_next;

    stopped_now = !command.acq_enable && m_event_active == 0 && status.pipeline_empty;
    m_stop_count = stopped_now ? ((m_stop_count < 64) ? m_stop_count + 1 : 64) : 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_status[lane].valid) begin
        m_event_active[lane*NUM_SLOTS+lane_status[lane].slot] = lane_status[lane].event_active;
      end
    end
  endtask

  always @(negedge clk) model_step();

  // ---------------------------------------------------------------------------
  // Triplicated words: copy probes and upsets
  // ---------------------------------------------------------------------------
  function automatic int unsigned shadow_word(input int unsigned addr);
    if (addr < 'h100) return (addr - 'h080) / 4;
    if (addr >= 'h300) return WordShadowSnap + (addr - 'h300) / 4;
    return WordShadowChannel + (addr - 'h100) / 'h20 * ChannelWords + (addr & 'h1F) / 4;
  endfunction

  // Register behind a shadow or pending word
  function automatic int unsigned word_address(input int unsigned word);
    int unsigned index;
    if (word < WordShadowChannel) return 'h080 + 4 * word;
    if (word >= WordShadowSnap && word < WordPendingLane) return 'h300 + 4 * (word - WordShadowSnap);
    if (word < WordShadowSnap) begin
      index = word - WordShadowChannel;
      return 'h100 + 'h20 * (index / ChannelWords) + 4 * (index % ChannelWords);
    end
    if (word < WordPendingChannel) return 'h080 + 4 * (word - WordPendingLane);
    index = word - WordPendingChannel;
    return 'h100 + 'h20 * (index / PendingChannelWords) + 4 * (index % PendingChannelWords);
  endfunction

  function automatic int unsigned word_width(input int unsigned word);
    if (word < WordActiveChannel) return 32;
    if (word < WordActiveSystem) return $bits(hdq_ch_cfg_t);
    return $bits(hdq_sys_cfg_t);
  endfunction

  // The active set keeps every bit of its structs, the others only their fields
  function automatic bit stored_bit(input int unsigned word, input int unsigned bit_index);
    bit [31:0] mask;
    if (word >= WordActiveChannel) return bit_index < word_width(word);
    mask = field_mask(word_address(word));
    return mask[bit_index];
  endfunction

  function automatic int unsigned random_stored_bit(input int unsigned word);
    int unsigned bit_index;
    do bit_index = $urandom_range(word_width(word) - 1); while (!stored_bit(word, bit_index));
    return bit_index;
  endfunction

  // Flips one bit of one copy. The copy keeps the value after the release, until its
  // next load or scrub, as a real upset would.
  `define TB_TMR_WORD(PATH, WORD, WIDTH) \
  logic [WIDTH-1:0] upset_value; \
  assign copies_agree[WORD] = PATH.copies[0] === PATH.copies[1] && \
      PATH.copies[0] === PATH.copies[2]; \
  always @(inject_event) begin \
    if (inject_word == (WORD)) begin \
      case (inject_copy) \
        0: begin \
          upset_value = PATH.copies[0]; \
          upset_value[inject_bit] = ~upset_value[inject_bit]; \
          force PATH.copies[0] = upset_value; \
          release PATH.copies[0]; \
        end \
        1: begin \
          upset_value = PATH.copies[1]; \
          upset_value[inject_bit] = ~upset_value[inject_bit]; \
          force PATH.copies[1] = upset_value; \
          release PATH.copies[1]; \
        end \
        default: begin \
          upset_value = PATH.copies[2]; \
          upset_value[inject_bit] = ~upset_value[inject_bit]; \
          force PATH.copies[2] = upset_value; \
          release PATH.copies[2]; \
        end \
      endcase \
    end \
  end

  for (genvar index = 0; index < 32; index++) begin : g_shadow_global
    `TB_TMR_WORD(dut.u_config.g_shadow_global[index].u_word, index, 32)
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_shadow_channel
    for (genvar index = 0; index < ChannelWords; index++) begin : g_word
      `TB_TMR_WORD(dut.u_config.g_shadow_channel[channel].g_word[index].u_word,
                   WordShadowChannel + channel * ChannelWords + index, 32)
    end
  end

  for (genvar index = 0; index < LaneWords; index++) begin : g_pending_lane
    `TB_TMR_WORD(dut.u_config.g_pending_lane[index].u_word, WordPendingLane + index, 32)
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_pending_channel
    for (genvar index = 0; index < PendingChannelWords; index++) begin : g_word
      `TB_TMR_WORD(dut.u_config.g_pending_channel[channel].g_word[index].u_word,
                   WordPendingChannel + channel * PendingChannelWords + index, 32)
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_active_channel
    `TB_TMR_WORD(dut.u_config.g_active_channel[channel].u_word, WordActiveChannel + channel, $bits(
                 hdq_ch_cfg_t))
  end

  if (1) begin : g_active_system
    `TB_TMR_WORD(dut.u_config.u_active_system, WordActiveSystem, $bits(hdq_sys_cfg_t))
  end

  for (genvar index = 0; index < SnapWords; index++) begin : g_shadow_snap
    `TB_TMR_WORD(dut.u_config.g_shadow_snap[index].u_word, WordShadowSnap + index, 32)
  end

  // Upsets are placed just after a rising edge, so the model sees them in the same cycle
  task automatic inject(input int unsigned word, input int unsigned copy,
                        input int unsigned bit_index);
    if (m_upset[word]) fail($sformatf("second upset in word %0d before its scrub", word));
    if (!stored_bit(word, bit_index))
      fail($sformatf("bit %0d of word %0d is not stored", bit_index, word));
    inject_word = word;
    inject_copy = copy;
    inject_bit  = bit_index;
    ->inject_event;
    #0;
    m_upset[word] = 1;
    if (word < WordPendingLane) n_upset_shadow++;
    else if (word < WordActiveChannel) n_upset_pending++;
    else n_upset_active++;
  endtask

  task automatic random_upset();
    for (int attempt = 0; attempt < 20; attempt++) begin
      automatic int unsigned word = $urandom_range(ScrubWords - 1);
      if (!m_upset[word] && (word >= WordActiveChannel || field_mask(
              word_address(word)
          ) != 0)) begin
        inject(word, $urandom_range(2), random_stored_bit(word));
        return;
      end
    end
  endtask

  // Background upsets, at most one outstanding in a word
  int unsigned upset_per_mille = 0;

  initial begin
    forever begin
      @(posedge clk);
      #0.2;
      if (rst_n && upset_per_mille != 0 && $urandom_range(999) < upset_per_mille) begin
        random_upset();
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter read emulator, answering after one to three cycles
  // ---------------------------------------------------------------------------
  int unsigned emulator_countdown = 0;
  bit [31:0] emulator_data;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_rsp <= '0;
      emulator_countdown = 0;
    end else begin
      cnt_rsp.valid <= 1'b0;
      if (emulator_countdown > 0) begin
        emulator_countdown--;
        if (emulator_countdown == 0) begin
          cnt_rsp.valid <= 1'b1;
          cnt_rsp.data  <= emulator_data;
        end
      end
      if (cnt_req.valid) begin
        automatic int unsigned delay = $urandom_range(1, 3);
        if (emulator_countdown != 0) fail("counter request while one is open");
        if (!m_access.busy || !m_access.remote || cnt_req.addr != m_access.addr[11:0]) begin
          fail($sformatf("counter request for %03h, access at %03h", cnt_req.addr, m_access.addr));
        end
        emulator_data = $urandom;
        remote_data.push_back(emulator_data);
        if (delay == 1) begin
          cnt_rsp.valid <= 1'b1;
          cnt_rsp.data  <= emulator_data;
        end else begin
          emulator_countdown = delay - 1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Status and lane status sources
  // ---------------------------------------------------------------------------
  int unsigned idle_percent = 5;
  int unsigned valid_percent = 90;
  bit [NUM_CHANNELS-1:0] idle_allowed = '1;
  bit quiet = 0;
  bit pattern_flood = 0;
  bit spec_flood = 0;
  bit spec_quiet = 0;
  int unsigned pulse_percent = 2;
  bit [NUM_CHANNELS-1:0] src_event_active = '0;
  bit [1:0] phase = 0;
  bit phase_slip = 0;

  // A slip moves the slot phase against the scrub order, whose 244 words are a whole number
  // of sample periods
  always @(posedge clk) begin
    phase <= phase + 1 + 2'(phase_slip);
    phase_slip = 0;
    time_now <= time_now + 1;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      automatic int unsigned ch = lane * NUM_SLOTS + phase;
      lane_status[lane] <= '0;
      lane_status[lane].valid <= $urandom_range(99) < valid_percent;
      lane_status[lane].slot <= phase;
      lane_status[lane].index <= 8'($urandom);
      lane_status[lane].idle <= idle_allowed[ch] && $urandom_range(99) < idle_percent;
      lane_status[lane].live <= $urandom_range(1);
      lane_status[lane].event_active <= quiet ? 1'b0 : src_event_active[ch];
    end
    if ($urandom_range(999) < 5) src_event_active[$urandom_range(15)] <= $urandom_range(1);

    status.single_errors <= ($urandom_range(
        999
    ) < pulse_percent) ? SINGLE_ERROR_WIDTH'($urandom_range(
        1, 3
    )) : '0;
    status.double_error <= $urandom_range(999) < pulse_percent;
    status.time_fifo_drops <= $urandom_range(
        999
    ) < pulse_percent ? TIME_DROP_WIDTH'($urandom_range(
        1, 4
    )) : '0;
    status.eng_merged <= $urandom_range(999) < pulse_percent;
    status.burst_trigger <= !spec_quiet && (spec_flood || $urandom_range(999) < pulse_percent);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      status.pattern_error[lane] <= pattern_flood || $urandom_range(999) < 3 * pulse_percent;
    end
    if ($urandom_range(999) < 3) status.align_error[$urandom_range(3)] <= 1'b1;
    if (command.realign) status.align_error <= '0;
    if ($urandom_range(999) < 4) status.lane_locked[$urandom_range(3)] <= $urandom_range(3) != 0;
    if ($urandom_range(999) < 4) status.buffer_ready <= $urandom_range(3) != 0;
    if ($urandom_range(999) < 4) status.flush_busy <= $urandom_range(3) == 0;
    status.pipeline_empty <= quiet ? 1'b1 : $urandom_range(99) < 95;

    // Spectra: error counts of up to five words a cycle
    status.spec.overrun <= !spec_quiet && (spec_flood || $urandom_range(999) < pulse_percent);
    status.spec.corrected <= spec_quiet ? '0 : spec_flood ? 3'd5 : ($urandom_range(
        999
    ) < pulse_percent) ? 3'($urandom_range(
        5, 1
    )) : '0;
    status.spec.uncorrectable <= spec_quiet ? '0 : spec_flood ? 3'($urandom_range(
        5, 4
    )) : ($urandom_range(
        999
    ) < pulse_percent) ? 3'($urandom_range(
        5, 1
    )) : '0;
    if ($urandom_range(999) < 4) status.spec.integrating <= $urandom_range(1);
    if ($urandom_range(999) < 4) status.spec.readout_busy <= $urandom_range(1);
    if ($urandom_range(9999) < 3) pps_period <= $urandom;

    // Snapshot unit: state levels, and pulses of records, candidates and ring errors
    if ($urandom_range(999) < 4) snap_status.armed <= $urandom_range(1);
    if ($urandom_range(999) < 4) snap_status.filling <= $urandom_range(1);
    if ($urandom_range(999) < 4) snap_status.sending <= $urandom_range(1);
    snap_status.ready <= !spec_quiet && (spec_flood || $urandom_range(999) < pulse_percent);
    snap_status.captured <= !spec_quiet && (spec_flood || $urandom_range(999) < pulse_percent);
    snap_status.missed <= spec_quiet ? '0 : spec_flood ? SNAP_MISS_WIDTH'(19) :
        ($urandom_range(999) < pulse_percent) ? SNAP_MISS_WIDTH'($urandom_range(19, 1)) : '0;
    snap_status.corrected <= !spec_quiet && (spec_flood || $urandom_range(999) < pulse_percent);
    snap_status.uncorrectable <= !spec_quiet &&
        (spec_flood || $urandom_range(999) < pulse_percent);
  end

  // ---------------------------------------------------------------------------
  // APB master
  // ---------------------------------------------------------------------------
  task automatic apb_transfer(input bit write, input int unsigned addr, input bit [31:0] wdata,
                              input bit [3:0] strb, output bit [31:0] rdata, output bit slverr);
    @(posedge clk);
    apb_req.psel    <= 1'b1;
    apb_req.penable <= 1'b0;
    apb_req.pwrite  <= write;
    apb_req.paddr   <= addr[11:0];
    apb_req.pwdata  <= write ? wdata : $urandom;
    apb_req.pstrb   <= write ? strb : 4'h0;
    apb_req.pprot   <= 3'($urandom);
    @(posedge clk);
    apb_req.penable <= 1'b1;
    do @(posedge clk); while (apb_rsp.pready !== 1'b1);
    rdata  = apb_rsp.prdata;
    slverr = apb_rsp.pslverr;
    apb_req.psel    <= 1'b0;
    apb_req.penable <= 1'b0;
  endtask

  task automatic write_reg(input int unsigned addr, input bit [31:0] data,
                           input bit [3:0] strb = 4'hF);
    bit [31:0] rdata;
    bit slverr;
    apb_transfer(1, addr, data, strb, rdata, slverr);
  endtask

  task automatic read_reg(input int unsigned addr, output bit [31:0] data);
    bit slverr;
    apb_transfer(0, addr, 0, 0, data, slverr);
  endtask

  task automatic idle_cycles(input int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // A value that is usually legal for the register
  function automatic bit [31:0] pick_value(input int unsigned addr);
    bit [31:0] v = $urandom;
    if ($urandom_range(3) == 0) return v;
    if (is_channel_reg(addr) && (addr & 'h1F) == 'h0C) begin
      v[7:0]  = $urandom_range(128, 1);
      v[15:8] = $urandom_range(128, 0);
      return v;
    end
    case (addr)
      'h080, 'h088: v[15:0] = $urandom_range(65535, 16);
      'h084, 'h0AC: v[15:0] = $urandom_range(65535, 1);
      'h08C: begin
        v[7:0]  = $urandom_range(255, 1);
        v[15:8] = $urandom_range(255, 1);
      end
      'h090: v[6:4] = $urandom_range(6, 3);
      'h094: v[9:0] = $urandom_range(1023, 1);
      'h098: begin
        v[3:0] = $urandom_range(15, 1);
        v[6:4] = $urandom_range(7, 1);
      end
      'h0A8: v[15:0] = $urandom_range(4500, 0);
      'h0B0: v[8:0] = $urandom_range(256, 0);
      'h0B8: v[3:0] = $urandom_range(12, 0);
      'h0C0, 'h0C8: v[9:0] = $urandom_range(1000, 1);
      'h0D0: v[15:0] = $urandom_range(4500, 0);
      'h0D4: v[15:0] = $urandom_range(65535, 517);
      'h0A4: v[7:0] = $urandom_range(15, 0);
      'h318: v[15:0] = $urandom_range(65535, 1);
      'h324: v[15:0] = $urandom_range(4500, 0);
      'h328: v[15:0] = $urandom_range(65535, 517);
      // Mostly settings that a COMMIT takes, with the capture channels mostly enabled
      'h310: v[1:0] = $urandom_range(2, 0);
      'h31C: v[9:0] = $urandom_range(3) == 0 ? $urandom_range(512, 0) : $urandom_range(2, 0);
      'h320: v[10:0] = 11'(2 * $urandom_range(512, 1));
      default: ;
    endcase
    if (addr >= 'h300 && addr < 'h310) v[8] = $urandom_range(3) != 0;
    if (addr >= 'h0E0 && addr < 'h100) begin
      v[3:0] = $urandom_range(15, 0);
      v[7:4] = $urandom_range(15, 0);
    end
    return v;
  endfunction

  // Every mapped address, for the reset-value sweep and random traffic
  int unsigned mapped  [$];
  int unsigned unmapped[$];

  function automatic void build_lists();
    for (int unsigned a = 0; a < 'h1000; a += 4) begin
      if (kind_of(a) != K_NONE) mapped.push_back(a);
      else unmapped.push_back(a);
    end
  endfunction

  function automatic int unsigned random_address();
    int unsigned r = $urandom_range(99);
    if (r < 4) return unmapped[$urandom_range(unmapped.size()-1)];
    if (r < 7) return $urandom_range('hFFF, 0) | 1;
    if (r < 10) return 'h00C;
    if (r < 13) return 'h010;
    if (r < 16) return 'h01C;
    if (r < 20) return 'h008;
    return mapped[$urandom_range(mapped.size()-1)];
  endfunction

  task automatic random_access();
    int unsigned addr = random_address();
    bit write = $urandom_range(1);
    bit [31:0] data = pick_value(addr & ~3);
    bit [3:0] strb = ($urandom_range(3) == 0) ? 4'($urandom) : 4'hF;
    bit [31:0] rdata;
    bit slverr;
    if (addr == 'h00C) data[0] = $urandom_range(3) != 0;
    if (addr == 'h010) data = 32'($urandom_range(63));
    apb_transfer(write, addr, data, strb, rdata, slverr);
    idle_cycles($urandom_range(3));
  endtask

  // One COMMIT case of the snapshot record rules
  typedef struct {
    bit [31:0] control;
    bit [31:0] pre;
    bit [31:0] length;
    bit [31:0] capture;
  } snap_case_t;

  // Snapshot shadow settings that a COMMIT takes, after random writes
  task automatic snap_settings_legal();
    write_reg('h310, 32'h0);
    write_reg('h320, 32'd1024);
    write_reg('h31C, 32'd256);
    if (!snap_commit_legal()) fail("snapshot shadow settings still refused");
  endtask

  task automatic wait_stopped();
    bit [31:0] value;
    write_reg('h008, 32'(m_test_pattern) << 4);
    quiet = 1;
    idle_cycles(80);
    read_reg('h014, value);
    if (!value[1]) fail("STOPPED not set after 80 quiet cycles");
  endtask

  // Waits for the cycle in which the scrubber visits the word
  task automatic wait_scrub(input int unsigned word);
    do begin
      @(posedge clk);
      #0.2;
    end while (m_scrub != word % ScrubWords);
  endtask

  task automatic expect_corrections(input bit [31:0] count_before, input int unsigned added,
                                    input string what);
    bit [31:0] after;
    read_reg('h054, after);
    if (after != count_before + added) begin
      fail($sformatf(
           "%s: CONFIG_CORRECTIONS went from %0d to %0d, expected +%0d",
           what,
           count_before,
           after,
           added
           ));
    end
  endtask

  // Upsets a copy right after its word was scrubbed, then checks that the scrubber has
  // corrected it one period later and counted it once
  task automatic upset_once(input int unsigned word, input int unsigned copy, input string what);
    bit [31:0] count_before;
    read_reg('h054, count_before);
    wait_scrub(word + 1);
    inject(word, copy, random_stored_bit(word));
    idle_cycles(ScrubPeriod);
    #0.2;
    if (!copies_agree[word])
      fail($sformatf("%s: copies differ a scrub period after the upset", what));
    idle_cycles(4);
    expect_corrections(count_before, 1, what);
  endtask

  // An upset ahead of a register write that lands offset cycles after the word's scrub
  task automatic race_write(input int unsigned addr, input int offset);
    bit [31:0] count_before;
    int unsigned word = shadow_word(addr);
    read_reg('h054, count_before);
    wait_scrub(word + ScrubWords + offset - 3);
    inject(word, $urandom_range(2), random_stored_bit(word));
    write_reg(addr, pick_value(addr) & field_mask(addr));
    idle_cycles(ScrubPeriod + 4);
    expect_corrections(count_before, (offset > 0) ? 1 : 0, $sformatf(
                       "write %0d cycles after the scrub", offset));
  endtask

  task automatic race_commit(input int unsigned word, input int offset);
    bit [31:0] count_before;
    read_reg('h054, count_before);
    wait_scrub(word + ScrubWords + offset - 3);
    inject(word, $urandom_range(2), random_stored_bit(word));
    write_reg('h00C, 1);
    idle_cycles(ScrubPeriod + 4);
    expect_corrections(count_before, (offset > 0) ? 1 : 0, $sformatf(
                       "COMMIT %0d cycles after the scrub", offset));
  endtask

  // ---------------------------------------------------------------------------
  // Test sequence
  // ---------------------------------------------------------------------------
  bit [31:0] value;
  bit        slverr;

  initial begin
    apb_req = '0;
    status = '0;
    snap_status = '0;
    status.lane_locked = '1;
    status.buffer_ready = 1'b1;
    lane_status = '0;
    time_now = {24'h123456, 24'hFFFF00};
    pps_period = 32'd450_000_000;
    model_reset();
    build_lists();
    if (ScrubWords != ScrubPeriod) fail($sformatf("%0d words in the scrub order", ScrubWords));

    // An access in the first cycle after reset
    idle_cycles(5);
    fork
      begin
        @(posedge clk);
        rst_n <= 1'b1;
      end
    join_none
    apb_transfer(0, 'h000, 0, 0, value, slverr);
    n_first_cycle++;
    if (value != 32'h4844_5141) fail("first access after reset");

    // Reset values of every register
    foreach (mapped[i]) begin
      read_reg(mapped[i], value);
    end

    // Errors: unmapped, unaligned, read-only writes, ranges
    foreach (unmapped[i]) begin
      if ($urandom_range(3) == 0)
        apb_transfer($urandom_range(1), unmapped[i], $urandom, 4'hF, value, slverr);
    end
    for (int i = 0; i < 40; i++) begin
      apb_transfer($urandom_range(1), mapped[$urandom_range(mapped.size()-1)] + $urandom_range(3, 1
                   ), $urandom, 4'hF, value, slverr);
    end
    foreach (mapped[i]) begin
      if (kind_of(mapped[i]) inside {K_RO, K_REMOTE} && $urandom_range(3) == 0) begin
        write_reg(mapped[i], $urandom);
      end
    end
    begin
      automatic
      int unsigned
      ranged[$] = '{
          'h080,
          'h084,
          'h088,
          'h08C,
          'h090,
          'h094,
          'h098,
          'h0A8,
          'h0AC,
          'h0B0,
          'h0B8,
          'h0C0,
          'h0C8,
          'h0D0,
          'h0D4,
          'h10C,
          'h2EC,
          'h114
      };
      foreach (ranged[i]) begin
        for (int k = 0; k < 12; k++) begin
          automatic bit [31:0] v = pick_value(ranged[i]);
          // Walk the edges of each field
          case (k % 4)
            0: v = 0;
            1: v = 32'hFFFF_FFFF;
            2: v = v ^ (32'h1 << $urandom_range(19));
            default: ;
          endcase
          write_reg(ranged[i], v, ($urandom_range(1) == 0) ? 4'hF : 4'($urandom));
        end
      end
      // Boundary values
      write_reg('h080, 15);
      write_reg('h080, 16);
      write_reg('h088, 15);
      write_reg('h088, 16);
      write_reg('h0A8, 4501);
      write_reg('h0A8, 4500);
      write_reg('h0B0, 257);
      write_reg('h0B0, 256);
      write_reg('h0B8, 13);
      write_reg('h0B8, 12);
      write_reg('h0C0, 1001);
      write_reg('h0C0, 1000);
      write_reg('h090, 32'h20);
      write_reg('h090, 32'h70);
      write_reg('h090, 32'h60);
      write_reg('h10C, 32'h0000_0081);
      write_reg('h10C, 32'h0000_8180);
      write_reg('h10C, 32'h0000_8080);
      write_reg('h0A4, 16);
      write_reg('h0A4, 15);
      write_reg('h0A4, 0);
      write_reg('h0C8, 0);
      write_reg('h0C8, 1);
      write_reg('h0C8, 1001);
      write_reg('h0C8, 1000);
      write_reg('h0D0, 4501);
      write_reg('h0D0, 4500);
      write_reg('h0D0, 0);
      write_reg('h0D4, 516);
      write_reg('h0D4, 517);
      write_reg('h0D4, 32'h0000_FFFF);
      write_reg('h0D4, 32'h0000_0400);
      // Merged with the old low byte, 0x0100 is below the minimum
      write_reg('h0D4, 32'h0000_0100, 4'b0010);
      write_reg('h0D4, 32'h0000_0300, 4'b0010);
      write_reg('h0C4, 32'hFFFF_FFFF);
      write_reg('h0C4, 32'h0000_0000);
      write_reg('h0CC, 32'hFFFF_0000);
      write_reg('h114 + 'h20 * 15, 32'hFFFF_FFFF);
      read_reg('h114 + 'h20 * 15, value);
      if (value != 32'h000F_FFFF) fail($sformatf("CH_SPEC(15) reads %h", value));

      // Pairs: a channel with itself, a channel named by another enabled pair in either
      // role, a disabled pair that names it, and byte writes that enable or rename
      write_reg('h0E0, 32'h0000_0133);
      write_reg('h0E0, 32'h0000_0154);
      write_reg('h0E4, 32'h0000_0165);
      write_reg('h0E4, 32'h0000_0145);
      write_reg('h0E4, 32'h0000_0176);
      write_reg('h0E8, 32'h0000_0087);
      write_reg('h0E8, 32'h0000_0117);
      write_reg('h0E8, 32'h0000_0198);
      write_reg('h0EC, 32'h0000_0087);
      write_reg('h0EC, 32'h0000_0100, 4'b0010);
      write_reg('h0EC, 32'h0000_0099, 4'b0001);
      write_reg('h0EC, 32'h0000_00A9, 4'b0001);
      write_reg('h0E0, 32'h0000_0054);
      write_reg('h0E4, 32'h0000_0154);
      write_reg('h0E0, 32'h0000_0145);
      write_reg('h0E0, 32'h0000_01BA);
      for (int i = 0; i < 60; i++) begin
        write_reg('h0E0 + 4 * $urandom_range(7), pick_value('h0E0), ($urandom_range(3
                  ) == 0) ? 4'($urandom) : 4'hF);
      end
      for (int p = 0; p < NUM_PAIRS; p++) read_reg('h0E0 + 4 * p, value);
      write_reg('h00C, 1);
      idle_cycles(4);
    end

    // TIME_SET while running, then while stopped
    write_reg('h008, 32'h1);
    write_reg('h010, 32'h4);
    write_reg('h010, 32'h7);
    write_reg('h024, 32'hABCDEF);
    write_reg('h028, 32'h123456);
    wait_stopped();
    write_reg('h010, 32'h4);
    write_reg('h010, 32'h3);
    write_reg('h010, 32'h4, 4'h2);
    quiet = 0;

    // STOPPED around its 64-cycle edge, read in every phase
    for (int offset = 0; offset < 6; offset++) begin
      idle_cycles(20);
      quiet = 1;
      idle_cycles(offset);
      for (int i = 0; i < 30; i++) read_reg('h014, value);
      quiet = 0;
    end

    // Byte strobes
    write_reg('h100 + 3 * 'h20, 32'hAAAA_5555, 4'b0011);
    write_reg('h100 + 3 * 'h20, 32'h1234_5678, 4'b1000);
    write_reg('h020, 32'hFFFF_FF5A, 4'b0000);
    write_reg('h020, 32'hFFFF_FF5A, 4'b0001);
    read_reg('h100 + 3 * 'h20, value);
    read_reg('h020, value);

    // Commit: every channel pending until its idle sample
    idle_allowed = '0;
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      write_reg('h100 + 'h20 * ch, {16'(100 + ch), 16'(50 + ch)});
      if (ch % 3 == 0) write_reg('h10C + 'h20 * ch, {12'd0, 4'd3, 8'd20, 8'(10 + ch)});
    end
    write_reg('h0A8, 1234);
    write_reg('h00C, 1);
    read_reg('h018, value);
    if (value != 32'hFFFF) fail($sformatf("COMMIT_PENDING %h after COMMIT", value));
    write_reg('h020, 32'hFF);
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      idle_allowed[ch] = 1;
      idle_percent = 50;
      idle_cycles(12);
      if (ch == 7) begin
        // A second COMMIT while half the channels have applied
        write_reg('h100 + 'h20 * 2, 32'h0070_0030);
        write_reg('h08C, 32'h0505);
        write_reg('h00C, 1);
      end
    end
    idle_cycles(40);
    read_reg('h018, value);
    read_reg('h01C, value);
    write_reg('h01C, value);
    read_reg('h01C, value);
    idle_percent = 50;
    wait (m_pending == 0);

    // Spectrum settings and CH_SPEC alone: every channel takes, and none pulses
    begin
      automatic int unsigned changed_before = n_take_changed;
      automatic int unsigned same_before = n_take_same;
      write_reg('h114 + 'h20 * 4, 32'h0003_0120);
      write_reg('h0C4, 1);
      write_reg('h0C8, 250);
      write_reg('h0CC, 32'h00F0);
      write_reg('h0D0, 1200);
      write_reg('h0D4, 600);
      write_reg('h00C, 1);
      idle_cycles(1);
      if (cfg.sys.spec.bin_map[4].offset !== 16'h0120 || cfg.sys.spec.bin_map[4].shift !== 4'd3 ||
          !cfg.sys.spec.enable || cfg.sys.spec.period_ms !== 10'd250 ||
          cfg.sys.spec.mask !== 16'h00F0 || cfg.sys.spec.budget !== 16'd1200 ||
          cfg.sys.spec.burst !== 16'd600) begin
        fail($sformatf("spectrum settings %h after COMMIT", cfg.sys.spec));
      end
      wait (m_pending == 0);
      if (n_take_changed != changed_before || n_take_same != same_before + NUM_CHANNELS) begin
        fail("takes of a COMMIT without lane changes");
      end

      // One channel's threshold
      changed_before = n_take_changed;
      same_before = n_take_same;
      write_reg('h100 + 'h20 * 6, 32'h0090_0030);
      write_reg('h00C, 1);
      wait (m_pending == 0);
      if (n_take_changed != changed_before + 1 || n_take_same != same_before + NUM_CHANNELS - 1) begin
        fail("takes of a COMMIT of CH_THR(6)");
      end

      // A lane setting of every channel, taken as soon as the pending set is loaded
      changed_before = n_take_changed;
      write_reg('h098, 32'h0200_1045);
      valid_percent = 100;
      idle_percent  = 100;
      write_reg('h00C, 1);
      wait (m_pending == 0);
      valid_percent = 90;
      idle_percent  = 50;
      if (n_take_changed != changed_before + NUM_CHANNELS || n_take_after_commit == 0) begin
        fail("takes of a COMMIT of CFD");
      end
    end

    // Spectrum counts show at once in their registers
    begin
      automatic bit [31:0] overruns_before, errors_before, overruns_after, errors_after;
      spec_quiet = 1;
      idle_cycles(4);
      read_reg('h058, overruns_before);
      read_reg('h05C, errors_before);
      @(posedge clk);
      #0.2;
      status.spec.overrun = 1'b1;
      status.spec.corrected = 3'd3;
      status.spec.uncorrectable = 3'd5;
      read_reg('h05C, errors_after);
      read_reg('h058, overruns_after);
      if (errors_after != errors_before + 32'h0005_0003 ||
          overruns_after != overruns_before + 1) begin
        fail($sformatf(
             "SPEC_ERRORS %h to %h, SPEC_OVERRUNS %h to %h",
             errors_before,
             errors_after,
             overruns_before,
             overruns_after
             ));
      end
      read_reg('h01C, value);
      if (value[11:9] != 3'b111) fail($sformatf("IRQ_STATUS %h after spectrum errors", value));
      write_reg('h01C, 32'h0000_0E00);
      read_reg('h01C, value);
      if (value[11:9] != 3'b000) fail($sformatf("IRQ_STATUS %h after its clear", value));

      // and so does a burst trigger, with BURST_EN clear and set
      for (int enable = 0; enable < 2; enable++) begin
        write_reg('h008, 32'(enable) << 8);
        write_reg('h01C, 32'h0000_1000);
        read_reg('h060, overruns_before);
        @(posedge clk);
        #0.2;
        status.burst_trigger = 1'b1;
        read_reg('h060, overruns_after);
        if (overruns_after != overruns_before + 1) begin
          fail($sformatf(
               "BURST_COUNT %h to %h with BURST_EN %0d", overruns_before, overruns_after, enable));
        end
        read_reg('h01C, value);
        if (!value[12]) fail($sformatf("IRQ_STATUS %h after a burst trigger", value));
      end
      write_reg('h008, 32'h0);

      // Snapshot counts and the record-ready interrupt, each pulse seen once
      read_reg('h064, overruns_before);
      read_reg('h068, errors_before);
      @(posedge clk);
      #0.2;
      snap_status.captured = 1'b1;
      snap_status.missed = SNAP_MISS_WIDTH'(19);
      snap_status.ready = 1'b1;
      snap_status.corrected = 1'b1;
      snap_status.uncorrectable = 1'b1;
      @(posedge clk);
      #0.2;
      snap_status.captured = 1'b0;
      snap_status.missed = '0;
      snap_status.ready = 1'b0;
      snap_status.corrected = 1'b0;
      snap_status.uncorrectable = 1'b0;
      read_reg('h064, overruns_after);
      read_reg('h068, errors_after);
      if (overruns_after != overruns_before + 1 || errors_after != errors_before + 19) begin
        fail($sformatf("SNAP_CAPTURES %h to %h, SNAP_MISSED %h to %h", overruns_before,
                       overruns_after, errors_before, errors_after));
      end
      read_reg('h06C, value);
      read_reg('h01C, value);
      if (!value[13]) fail($sformatf("IRQ_STATUS %h after a record ready", value));
      write_reg('h01C, 32'h0000_2000);
      read_reg('h01C, value);
      if (value[13]) fail($sformatf("IRQ_STATUS %h after clearing SNAP_READY", value));

      // The candidate counts wrap
      @(posedge clk);
      #0.2;
      force dut.snap_captures = 32'hFFFF_FFFF;
      force dut.snap_missed = 32'hFFFF_FFF0;
      release dut.snap_captures;
      release dut.snap_missed;
      m_snap_captures = 32'hFFFF_FFFF;
      m_snap_missed = 32'hFFFF_FFF0;
      snap_status.captured = 1'b1;
      snap_status.missed = SNAP_MISS_WIDTH'(17);
      @(posedge clk);
      #0.2;
      snap_status.captured = 1'b0;
      snap_status.missed = '0;
      read_reg('h064, value);
      if (value != 0) fail($sformatf("SNAP_CAPTURES %h after wrapping", value));
      read_reg('h068, value);
      if (value != 1) fail($sformatf("SNAP_MISSED %h after wrapping", value));
      n_snap_wrap++;
      spec_quiet = 0;
    end

    // Snapshot commands, alone, together and in a refused TIME_SET write
    write_reg('h010, 32'h08);
    write_reg('h010, 32'h10);
    write_reg('h010, 32'h20);
    write_reg('h010, 32'h38);
    write_reg('h010, 32'h3F, 4'h2);
    write_reg('h008, 32'h1);
    write_reg('h010, 32'h3C);
    write_reg('h008, 32'h0);

    // Snapshot settings checked at the write, then the record rules at COMMIT. Every refused
    // COMMIT holds a lane setting too, which must not be taken.
    write_reg('h318, 0);
    write_reg('h318, 1);
    write_reg('h324, 4501);
    write_reg('h324, 4500);
    write_reg('h328, 516);
    write_reg('h328, 517);
    write_reg('h328, 32'h0000_0100, 4'b0010);
    write_reg('h320, 32'h7FF);
    write_reg('h31C, 32'h3FF);
    write_reg('h310, 32'hFFFF_FFFF);
    read_reg('h310, value);
    if (value != 32'h133) fail($sformatf("SNAP_CTRL reads %h", value));
    begin
      automatic hdq_sys_cfg_t settings_before;
      automatic bit expect_refused;
      automatic snap_case_t cases[$] = '{
          '{32'h001, 0, 1023, 32'h105},
          '{32'h001, 0, 0, 32'h105},
          '{32'h001, 0, 1, 32'h105},
          '{32'h001, 0, 1026, 32'h105},
          '{32'h001, 0, 2046, 32'h105},
          '{32'h001, 513, 1024, 32'h105},
          '{32'h002, 302, 300, 32'h105},
          '{32'h003, 0, 1024, 32'h105},
          '{32'h001, 0, 1024, 32'h005},
          '{32'h002, 0, 1024, 32'h005},
          '{32'h001, 2, 2, 32'h105},
          '{32'h002, 512, 1024, 32'h10F},
          '{32'h131, 0, 2, 32'h100},
          '{32'h000, 1000, 1000, 32'h000},
          '{32'h000, 7, 1000, 32'h000}
      };
      foreach (cases[i]) begin
        write_reg('h310, cases[i].control);
        write_reg('h31C, cases[i].pre);
        write_reg('h320, cases[i].length);
        write_reg('h300 + 4 * (i % 4), cases[i].capture);
        for (int c = 0; c < 4; c++) begin
          if (c != i % 4) write_reg('h300 + 4 * c, 32'(c));
        end
        write_reg('h100 + 'h20 * (i % 16), {16'(200 + i), 16'(20 + i)});
        // Every other COMMIT also changes the prescale, so it is held whether refused or not
        if (i % 2 == 0) write_reg('h318, 32'(2 + i));
        expect_refused = !snap_commit_legal();
        settings_before = cfg.sys;
        apb_transfer(1, 'h00C, 1, 4'hF, value, slverr);
        if (slverr != expect_refused) begin
          fail($sformatf("snapshot case %0d: COMMIT PSLVERR %0d, expected %0d", i, slverr,
                         expect_refused));
        end
        idle_cycles(2);
        if (expect_refused && (cfg.sys !== settings_before || m_pending != 0)) begin
          fail($sformatf("snapshot case %0d: a refused COMMIT changed the settings", i));
        end
        if (!expect_refused && cfg.sys.snap.length !== cases[i].length[10:0]) begin
          fail($sformatf("snapshot case %0d: LENGTH %0d after COMMIT", i, cfg.sys.snap.length));
        end
        wait (m_pending == 0);
      end
    end

    // Random traffic with idle samples, status events and upsets
    upset_per_mille = 20;
    idle_allowed = '1;
    idle_percent = 5;
    for (int i = 0; i < 4000; i++) begin
      if (i % 500 == 250) begin
        quiet = 1;
        idle_cycles(70);
      end
      if (i % 500 == 300) quiet = 0;
      random_access();
    end
    snap_settings_legal();

    // Reset in the middle of traffic, each time followed by an access
    for (int i = 0; i < 12; i++) begin
      fork
        begin
          repeat (3) random_access();
        end
        begin
          idle_cycles($urandom_range(12, 1));
          rst_n <= 1'b0;
          n_resets_mid++;
          idle_cycles($urandom_range(4, 1));
          rst_n <= 1'b1;
        end
      join
      random_access();
    end
    snap_settings_legal();

    // Upsets in every set of channel 9, each alone
    upset_per_mille = 0;
    idle_allowed = '1;
    idle_percent = 50;
    idle_cycles(ScrubPeriod + 300);
    begin
      automatic int unsigned thr9 = shadow_word('h100 + 'h20 * 9);
      automatic int unsigned trim9 = WordPendingChannel + 9 * PendingChannelWords + 2;
      automatic int unsigned active9 = WordActiveChannel + 9;
      automatic bit [31:0] count_before;
      automatic hdq_ch_cfg_t setting9 = cfg.ch[9];

      // Active set, then another copy of the same word once corrected
      upset_once(active9, 1, "active channel 9");
      upset_once(active9, 2, "active channel 9, second copy");
      upset_once(WordActiveSystem, 0, "active system");
      upset_once((REG_SPEC_BURST - 'h080) / 4, 1, "shadow SPEC_BURST");
      upset_once(shadow_word('h114 + 'h20 * 9), 2, "shadow CH_SPEC(9)");
      if (cfg.ch[9] !== setting9) fail("channel 9 changed under upsets of its active copies");

      // Shadow upset committed before its scrub
      write_reg('h100 + 'h20 * 9, 32'h0123_0045);
      read_reg('h054, count_before);
      wait_scrub(thr9 + 1);
      inject(thr9, 0, 5);
      inject(thr9 - 1, 2, random_stored_bit(thr9 - 1));
      read_reg('h100 + 'h20 * 9, value);
      write_reg('h00C, 1);
      wait (m_pending == 0);
      idle_cycles(2);
      if (cfg.ch[9].thr_lo !== 16'h0045 || cfg.ch[9].thr_hi !== 16'h0123) begin
        fail($sformatf(
             "channel 9 took thresholds %h and %h from an upset shadow",
             cfg.ch[9].thr_hi,
             cfg.ch[9].thr_lo
             ));
      end
      idle_cycles(ScrubPeriod + 4);
      expect_corrections(count_before, 2, "two shadow words");
      upset_once(thr9, 2, "shadow CH_THR(9), second copy");

      // Pending upset taken by a channel that waits for its idle sample
      idle_allowed[9] = 0;
      write_reg('h108 + 'h20 * 9, 32'h0000_1A5A);
      write_reg('h00C, 1);
      read_reg('h054, count_before);
      wait_scrub(trim9 + 1);
      inject(trim9, 0, 3);
      idle_cycles(20);
      read_reg('h018, value);
      if (value[9] !== 1'b1) fail("channel 9 no longer pending");
      idle_allowed[9] = 1;
      wait (m_pending == 0);
      idle_cycles(2);
      if (cfg.ch[9].trim !== 14'h1A5A) fail($sformatf("channel 9 took trim %h", cfg.ch[9].trim));
      idle_cycles(ScrubPeriod + 4);
      expect_corrections(count_before, 1, "pending CH_TRIM(9)");
      upset_once(trim9, 1, "pending CH_TRIM(9), second copy");
    end

    // Scrub against a register write and a COMMIT on the same word
    for (int offset = -2; offset <= 2; offset++) race_write('h110 + 'h20 * 9, offset);
    for (int offset = -1; offset <= 1; offset++) begin
      race_commit(WordPendingChannel + 9 * PendingChannelWords, offset);
      race_commit(WordActiveSystem, offset);
    end

    // Scrub against a channel taking the pending set, with the idle sample placed on the
    // scrub cycle. The lane stream drops samples at random, so it may take a few tries.
    for (int attempt = 0; attempt < 20 && n_race_take == 0; attempt++) begin
      automatic int unsigned word = WordActiveChannel + 9;
      idle_allowed[9] = 0;
      write_reg('h104 + 'h20 * 9, 32'h4 | 32'($urandom_range(3)));
      write_reg('h00C, 1);
      wait (m_pending == 16'h0200);
      do begin
        wait_scrub(word - 1);
        if (phase != 2'd1) phase_slip = 1;
      end while (phase != 2'd1);
      inject(word, $urandom_range(2), random_stored_bit(word));
      idle_percent = 100;
      idle_allowed[9] = 1;
      wait (m_pending == 0);
      idle_percent = 50;
      idle_cycles(ScrubPeriod + 4);
    end
    if (cfg.ch[9].trim !== 14'h1A5A) fail("channel 9 lost its trim");

    // Commit time-out: channels 5, 7, 9, 10 and 12, on every slot, never report an idle
    // sample before it
    upset_per_mille = 2;
    idle_allowed = '1;
    idle_allowed[5] = 0;
    idle_allowed[7] = 0;
    idle_allowed[9] = 0;
    idle_allowed[10] = 0;
    idle_allowed[12] = 0;
    idle_percent = 30;
    write_reg('h020, 32'hFF);
    write_reg('h100 + 'h20 * 5, 32'h0200_0100);
    write_reg('h10C + 'h20 * 9, 32'h0000_0808);
    write_reg('h00C, 1);
    idle_cycles(200);
    read_reg('h018, value);
    if (value != 32'h16A0) fail($sformatf("COMMIT_PENDING %h before the time-out", value));
    write_reg('h01C, 32'hFF);

    // Pattern counters saturate while the commit waits
    pattern_flood = 1;
    spec_flood = 1;
    idle_cycles(70_000);
    pattern_flood = 0;
    spec_flood = 0;
    spec_quiet = 1;
    idle_cycles(4);
    read_reg('h058, value);
    if (value != 32'hFFFF) fail($sformatf("SPEC_OVERRUNS %h after the flood", value));
    read_reg('h05C, value);
    if (value != 32'hFFFF_FFFF) fail($sformatf("SPEC_ERRORS %h after the flood", value));
    read_reg('h060, value);
    if (value != 32'hFFFF) fail($sformatf("BURST_COUNT %h after the flood", value));
    read_reg('h06C, value);
    if (value != 32'hFFFF_FFFF) fail($sformatf("SNAP_ERRORS %h after the flood", value));
    spec_quiet = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) read_reg('h040 + 4 * lane, value);
    if (value != 32'hFFFF) fail($sformatf("PATTERN_ERRORS(3) %h after the flood", value));
    write_reg('h008, 32'h50);
    for (int lane = 0; lane < NUM_LANES; lane++) read_reg('h040 + 4 * lane, value);
    write_reg('h008, 32'h00);
    idle_cycles(int'(TimeoutCycles) - 300 - 70_000 - 60);
    read_reg('h018, value);
    if (value != 32'h16A0) fail($sformatf("COMMIT_PENDING %h just before the time-out", value));
    // The stuck channels turn idle once the time-out has begun, so those whose slot's
    // status comes after the first timed-out cycle are forced over an idle status
    wait (cycle >= m_commit_cycle + TimeoutCycles);
    valid_percent = 100;
    idle_percent  = 100;
    idle_allowed  = '1;
    idle_cycles(8);
    valid_percent = 90;
    idle_percent  = 30;
    idle_cycles(192);
    read_reg('h018, value);
    if (value != 0) fail($sformatf("COMMIT_PENDING %h after the time-out", value));
    read_reg('h01C, value);
    if (value[6:5] != 2'b11) fail($sformatf("IRQ_STATUS %h after the time-out", value));

    // The correction count saturates
    upset_per_mille = 0;
    idle_cycles(ScrubPeriod + 4);
    @(posedge clk);
    #0.2;
    force dut.config_corrections = 16'hFFFE;
    release dut.config_corrections;
    m_corrections = 16'hFFFE;
    upset_once(WordActiveChannel + 3, 0, "count one below saturation");
    begin
      automatic bit [31:0] count_before;
      read_reg('h054, count_before);
      wait_scrub(WordShadowChannel + 1);
      inject(WordShadowChannel, 1, random_stored_bit(WordShadowChannel));
      idle_cycles(ScrubPeriod + 4);
      expect_corrections(count_before, 0, "saturated count");
      if (count_before != 32'hFFFF)
        fail($sformatf("CONFIG_CORRECTIONS %h, expected FFFF", count_before));
    end
    upset_per_mille = 20;

    // A little more traffic to close
    idle_allowed = '1;
    for (int i = 0; i < 300; i++) random_access();
    idle_cycles(10);

    // Each scenario must have happened
    if (n_first_cycle == 0 || n_apply_idle < 50 || n_apply_force == 0 || n_restart == 0 ||
        n_force_late == 0 || n_force_over_idle == 0 ||
        n_no_restart == 0 || n_commit < 10 || n_recommit == 0 || n_done < 5 ||
        n_error[K_NONE] == 0 || n_error[K_RO] == 0 || n_error[K_REMOTE] == 0 ||
        n_range_error == 0 || n_time_set_error == 0 || n_time_set_ok == 0 || n_remote < 20 ||
        n_resets_mid == 0 || n_irq_rise == 0 || n_clear == 0 || n_strobe_partial == 0 ||
        n_upset_shadow < 10 || n_upset_pending < 10 || n_upset_active < 10 || n_corrected < 30 ||
        n_race_write == 0 || n_race_commit == 0 || n_race_take == 0 || n_saturated == 0 ||
        n_take_changed == 0 || n_take_same == 0 || n_force_changed == 0 || n_force_same == 0 ||
        n_take_after_commit == 0 || n_spec_overrun == 0 || n_spec_errors == 0 ||
        n_spec_saturated == 0 || n_burst == 0 || n_burst_saturated == 0 || n_feed_change == 0 ||
        n_feed_same == 0 || n_snap_refused < 8 || n_snap_commit < 5 || n_snap_cmd < 5 ||
        n_snap_ready == 0 || n_snap_saturated == 0 || n_snap_wrap == 0 || n_hold < 5 ||
        n_hold_refused == 0 || n_commit_unheld < 5) begin
      fail("a scenario was not reached");
    end
    $display("applies %0d (restart %0d, none %0d), forced %0d, commits %0d (again %0d)",
             n_apply_idle, n_restart, n_no_restart, n_apply_force, n_commit, n_recommit);
    $display("forced after the first timed-out cycle %0d, over an idle status %0d", n_force_late,
             n_force_over_idle);
    $display("errors: unmapped %0d, read-only %0d, counter %0d, range %0d, time-set %0d",
             n_error[K_NONE], n_error[K_RO], n_error[K_REMOTE], n_range_error, n_time_set_error);
    $display("counter reads %0d (4 wait states %0d), resets %0d, irq rises %0d, clears %0d",
             n_remote, n_max_wait, n_resets_mid, n_irq_rise, n_clear);
    $display("upsets: shadow %0d, pending %0d, active %0d, corrected %0d, saturated %0d",
             n_upset_shadow, n_upset_pending, n_upset_active, n_corrected, n_saturated);
    $display("scrub races: write %0d, commit %0d, take %0d", n_race_write, n_race_commit,
             n_race_take);
    $display("settings takes: changed %0d, same %0d, forced changed %0d, forced same %0d",
             n_take_changed, n_take_same, n_force_changed, n_force_same);
    $display("takes in the cycle after a COMMIT %0d, spectrum overruns %0d, error cycles %0d",
             n_take_after_commit, n_spec_overrun, n_spec_errors);
    $display("burst triggers %0d (at the top %0d), commits changing the feed %0d, not %0d",
             n_burst, n_burst_saturated, n_feed_change, n_feed_same);
    $display("snapshot: refused commits %0d, commits of new settings %0d, command writes %0d",
             n_snap_refused, n_snap_commit, n_snap_cmd);
    $display("snapshot: records ready %0d, saturated error cycles %0d, counter wraps %0d",
             n_snap_ready, n_snap_saturated, n_snap_wrap);
    $display("prescale holds %0d (refused %0d), commits without a hold %0d", n_hold,
             n_hold_refused, n_commit_unheld);

    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #5ms;
    $fatal(1, "watchdog");
  end

endmodule
