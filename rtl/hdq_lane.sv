// One lane of four time-multiplexed channels, from the ADC port to event reports.
// Each stage handles one channel per cycle in slot order, so every per-channel
// loop has the four cycles of a sample period to close. The trigger feeds its
// gate back to the baseline and its idle and live state out to control and rates,
// and the constant-fraction timing runs beside the trigger and the pulse stage.
module hdq_lane
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    // ADC deserializer
    input logic [ADC_WIDTH-1:0] adc_data,
    input logic                 adc_ovr,
    input logic                 adc_frame,
    input logic                 adc_valid,

    // Frame alignment
    output logic                  frame_seen,
    input  logic [SLOT_WIDTH-1:0] lane_delay,
    input  logic                  lane_locked,
    output logic                  pattern_error,

    // Configuration and time
    input hdq_cfg_t                  cfg,
    input logic                      acq_enable,
    input logic                      test_pattern,
    input logic      [NUM_SLOTS-1:0] ch_restart,
    input logic      [NUM_SLOTS-1:0] force_apply,
    input hdq_time_t                 time_code,

    // Results
    output hdq_report_t                                      report,
    output hdq_ch_status_t                                   status,
    output logic           [NUM_SLOTS-1:0][SAMPLE_WIDTH-1:0] baseline,

    // Snapshot tap and opens
    input  snap_tap_e      tap_select,
    output hdq_snap_tap_t  tap,
    output hdq_snap_open_t open_candidate
);

  hdq_sample_t    sample;
  hdq_bl_sample_t bl_sample;
  hdq_shaped_t    shaped;
  hdq_gate_t      gate;
  hdq_trig_t      trig;
  hdq_cfd_t       cfd;

  hdq_lane_in #(
      .LANE(LANE)
  ) u_lane_in (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_data     (adc_data),
      .adc_ovr      (adc_ovr),
      .adc_frame    (adc_frame),
      .adc_valid    (adc_valid),
      .frame_seen   (frame_seen),
      .lane_delay   (lane_delay),
      .lane_locked  (lane_locked),
      .acq_enable   (acq_enable),
      .cfg          (cfg),
      .test_pattern (test_pattern),
      .time_code    (time_code),
      .sample       (sample),
      .pattern_error(pattern_error)
  );

  // Restart of a lock
  //
  // When lane_locked rises after a REALIGN, the trigger still reads valid samples of the
  // old grid, and a restart taken there would cost them their live time. We delay the
  // rise along with the samples, so the request for every slot is raised in the cycle in
  // which slot 0 of the new grid sits in the trigger's input register. By then the
  // slots' last old samples have passed that register, so each slot takes the request
  // with its first valid sample of the new grid, whether or not the relock left it an
  // invalid sample. The rise comes one cycle before that slot 0 leaves the input stage,
  // and the trigger's input register is 12 cycles behind that stage.
  localparam int unsigned LockToTrigger = 13;

  logic                     locked_last;
  logic                     lock_rise;
  logic [LockToTrigger-1:0] lock_travel;
  logic                     lock_restart;
  logic [    NUM_SLOTS-1:0] front_restart;
  logic [    NUM_SLOTS-1:0] trigger_restart;

  assign lock_rise = lane_locked && !locked_last;
  assign lock_restart = lock_travel[LockToTrigger-1];

  // A lock or relock restarts the front end at once, as a settings change does, and the
  // trigger on the new grid
  assign front_restart   = ch_restart | {NUM_SLOTS{lock_rise}};
  assign trigger_restart = ch_restart | {NUM_SLOTS{lock_restart}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      locked_last <= 1'b0;
      lock_travel <= '0;
    end else begin
      locked_last <= lane_locked;
      lock_travel <= {lock_travel[LockToTrigger-2:0], lock_rise};
    end
  end

  hdq_baseline #(
      .LANE(LANE)
  ) u_baseline (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ch_restart(front_restart),
      .time_code (time_code),
      .sample    (sample),
      .gate      (gate),
      .bl_sample (bl_sample),
      .baseline  (baseline)
  );

  hdq_shaper #(
      .LANE(LANE)
  ) u_shaper (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ch_restart(front_restart),
      .bl_sample (bl_sample),
      .shaped    (shaped)
  );

  hdq_trigger #(
      .LANE(LANE)
  ) u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .ch_restart (trigger_restart),
      .force_apply(force_apply),
      .time_code  (time_code),
      .shaped     (shaped),
      .gate       (gate),
      .trig       (trig),
      .status     (status)
  );

  hdq_cfd #(
      .LANE(LANE)
  ) u_cfd (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .shaped(shaped),
      .trig  (trig),
      .cfd   (cfd)
  );

  hdq_pulse #(
      .LANE(LANE)
  ) u_pulse (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .trig  (trig),
      .cfd   (cfd),
      .report(report)
  );

  hdq_lane_tap #(
      .LANE(LANE)
  ) u_tap (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .bl_sample     (bl_sample),
      .shaped        (shaped),
      .status        (status),
      .time_code     (time_code),
      .tap_select    (tap_select),
      .tap           (tap),
      .open_candidate(open_candidate)
  );

`ifndef SYNTHESIS
  // Report point
  //
  // We count samples from each event open on the status stream, independently of
  // the trigger's own ages. The open o lies RISE_QUAL - 1 samples before the
  // qualifying sample q that the status marks. A report must come at or after
  // q + VETO_WINDOW, q + PAIR_REACH, o + PEAK_DELAY + PILEUP_GUARD and
  // o + CFD_WINDOW + 1. Reports sent early by a forced apply are left out, and a
  // close at MAX_DURATION is checked like any other.
  // Status leads the trigger's report strobe by its output register.
  localparam int unsigned OpenAgeWidth = 16;
  localparam int unsigned StatusToReport = PULSE_LATENCY + 1;
  localparam logic [OpenAgeWidth-1:0] OpenAgeMax = '1;

  logic        [     NUM_SLOTS-1:0][OpenAgeWidth-1:0] open_age;
  logic        [StatusToReport-1:0]                   status_valid_last;
  logic        [StatusToReport-1:0][  SLOT_WIDTH-1:0] status_slot_last;
  int unsigned                                        veto_window;
  int unsigned                                        rise_qual;
  int unsigned                                        pileup_end;
  int unsigned                                        cfd_window;
  logic                                               checked_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_age <= {NUM_SLOTS{OpenAgeMax}};
    end else if (status.valid) begin
      if (status.event_open) begin
        open_age[status.slot] <= '0;
      end else if (open_age[status.slot] != OpenAgeMax) begin
        open_age[status.slot] <= open_age[status.slot] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_last <= '0;
      status_slot_last  <= '0;
    end else begin
      status_valid_last <= {status_valid_last[StatusToReport-2:0], status.valid};
      status_slot_last  <= {status_slot_last[StatusToReport-2:0], status.slot};
    end
  end

  assign veto_window = 32'(cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)].veto_window);
  assign rise_qual = 32'(cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)].rise_qual);
  assign pileup_end = 32'(cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)].peak_delay)
                    + 32'(cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)].pileup_guard);
  assign cfd_window = 32'(cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)].cfd_window);
  assign checked_report = trig.valid && trig.report && !trig.report_early;

  a_report_after_veto_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_report |-> 32'(open_age[trig.slot]) >= veto_window)
  else
    $error(
        "hdq_lane: slot %0d reported %0d samples after its open", trig.slot, open_age[trig.slot]
    );

  a_report_after_pair_reach :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_report |-> 32'(open_age[trig.slot]) >= PAIR_REACH)
  else $error("hdq_lane: slot %0d reported before its pair partner could qualify", trig.slot);

  a_report_after_pileup_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_report |-> 32'(open_age[trig.slot]) + rise_qual >= pileup_end + 1)
  else $error("hdq_lane: slot %0d reported before its pile-up window ended", trig.slot);

  a_report_after_cfd_window :
  assert property (@(posedge clk) disable iff (!rst_n)
    checked_report |-> 32'(open_age[trig.slot]) + rise_qual >= cfd_window + 2)
  else $error("hdq_lane: slot %0d reported before its timing window ended", trig.slot);

  // Tap latency against the input stage: one sample period for the early taps, three for
  // the late ones
  localparam int unsigned EarlyTapLag = CYCLES_PER_SAMPLE * SNAP_TAP_EARLY_PERIODS;
  localparam int unsigned LateTapLag = CYCLES_PER_SAMPLE * SNAP_TAP_LATE_PERIODS;

  logic [       LateTapLag-1:0]                        input_valid_last;
  logic [       LateTapLag-1:0][      INDEX_WIDTH-1:0] input_index_last;
  logic [SNAP_SAMPLE_WIDTH-1:0]                        input_raw_word;
  logic [       LateTapLag-1:0][SNAP_SAMPLE_WIDTH-1:0] input_raw_last;

  assign input_raw_word = {
    sample.saturated,
    sample.x > 16'sd16383 ? 15'h3FFF : (sample.x < -16'sd16384 ? 15'h4000 : sample.x[14:0])
  };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      input_valid_last <= '0;
      input_index_last <= '0;
      input_raw_last   <= '0;
    end else begin
      input_valid_last <= {input_valid_last[LateTapLag-2:0], sample.valid};
      input_index_last <= {input_index_last[LateTapLag-2:0], sample.index};
      input_raw_last   <= {input_raw_last[LateTapLag-2:0], input_raw_word};
    end
  end

  a_tap_raw_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap.valid && tap.tap == TAP_RAW |->
      input_valid_last[EarlyTapLag-1] && tap.value == input_raw_last[EarlyTapLag-1])
  else $error("hdq_lane: RAW tap entry %04h off its input sample", tap.value);

  a_tap_late_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    tap.valid && (tap.tap == TAP_FAST || tap.tap == TAP_SHAPED) |->
      input_valid_last[LateTapLag-1] && $past(
      shaped.index
  ) == input_index_last[LateTapLag-1])
  else $error("hdq_lane: late tap entry off its input sample");

  // Lock restart
  //
  // The request must meet slot 0 of the new grid in the trigger's input register, so
  // that no old sample takes it and no slot waits past its new grid for a later gap.
  // We compare with the index that slot 0 carried out of the input stage, and check
  // that every slot takes the request with a sample at or after that index.
  localparam int unsigned IndexHalf = 1 << (INDEX_WIDTH - 1);

  logic                   trigger_valid;
  logic [ SLOT_WIDTH-1:0] trigger_slot;
  logic [INDEX_WIDTH-1:0] trigger_index;
  logic                   lock_rise_last;
  logic                   lock_index_known;
  logic [INDEX_WIDTH-1:0] lock_index;
  logic [  NUM_SLOTS-1:0] lock_untaken;
  logic [  NUM_SLOTS-1:0] slot_taken;
  logic [INDEX_WIDTH-1:0] taken_offset;

  assign slot_taken   = trigger_valid ? NUM_SLOTS'(1) << trigger_slot : '0;
  assign taken_offset = trigger_index - lock_index;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trigger_valid    <= 1'b0;
      trigger_slot     <= '0;
      trigger_index    <= '0;
      lock_rise_last   <= 1'b0;
      lock_index_known <= 1'b0;
      lock_index       <= '0;
      lock_untaken     <= '0;
    end else begin
      trigger_valid  <= shaped.valid;
      trigger_slot   <= shaped.slot;
      trigger_index  <= shaped.index;
      lock_rise_last <= lock_rise;
      if (lock_rise_last) begin
        lock_index_known <= 1'b1;
        lock_index       <= sample.index;
      end
      lock_untaken <= (lock_untaken | {NUM_SLOTS{lock_restart}}) & ~slot_taken;
    end
  end

  a_lock_restart_on_new_grid :
  assert property (@(posedge clk) disable iff (!rst_n)
    lock_restart |-> lock_index_known && trigger_slot == '0 && trigger_index == lock_index)
  else
    $error(
        "hdq_lane: lock restart met slot %0d index %0d, new grid starts at index %0d",
        trigger_slot,
        trigger_index,
        lock_index
    );

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_lock_restart_check
    a_lock_restart_taken_on_new_grid :
    assert property (@(posedge clk) disable iff (!rst_n)
      slot_taken[slot] && (lock_untaken[slot] || lock_restart) |->
        32'(taken_offset) < IndexHalf)
    else $error("hdq_lane: slot %0d took its lock restart on a sample of the old grid", slot);
  end

  c_lock_restart_without_gap :
  cover property (@(posedge clk) disable iff (!rst_n) lock_restart && trigger_valid && $past(
      trigger_valid, NUM_SLOTS
  ));

  // Reports leave on the common phase of their slot, which the veto delay relies on
  a_report_on_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    report.valid |-> status_valid_last[StatusToReport-1] && report.event_data.channel
      == CHANNEL_WIDTH'(LANE * NUM_SLOTS) + CHANNEL_WIDTH'(status_slot_last[StatusToReport-1]))
  else $error("hdq_lane: report of channel %0d off its slot", report.event_data.channel);
`endif

endmodule
