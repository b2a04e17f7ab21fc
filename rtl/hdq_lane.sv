// One lane of four time-multiplexed channels, from the ADC port to event reports.
// Each stage handles one channel per cycle in slot order, so every per-channel
// loop has the four cycles of a sample period to close. The trigger feeds its
// gate back to the baseline and its idle and live state out to control and rates.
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
    output logic           [NUM_SLOTS-1:0][SAMPLE_WIDTH-1:0] baseline
);

  hdq_sample_t    sample;
  hdq_bl_sample_t bl_sample;
  hdq_shaped_t    shaped;
  hdq_gate_t      gate;
  hdq_trig_t      trig;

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
      .cfg          (cfg),
      .test_pattern (test_pattern),
      .time_code    (time_code),
      .sample       (sample),
      .pattern_error(pattern_error)
  );

  hdq_baseline #(
      .LANE(LANE)
  ) u_baseline (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ch_restart(ch_restart),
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
      .ch_restart(ch_restart),
      .bl_sample (bl_sample),
      .shaped    (shaped)
  );

  hdq_trigger #(
      .LANE(LANE)
  ) u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .acq_enable (acq_enable),
      .ch_restart (ch_restart),
      .force_apply(force_apply),
      .time_code  (time_code),
      .shaped     (shaped),
      .gate       (gate),
      .trig       (trig),
      .status     (status)
  );

  hdq_pulse #(
      .LANE(LANE)
  ) u_pulse (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .trig  (trig),
      .report(report)
  );

endmodule
