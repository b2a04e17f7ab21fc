// Hawkesbury-DAQ pulse processor and event aggregator, one instance of sixteen channels.
// Four lanes turn ADC samples into event reports, the veto stage marks or discards
// them, the scheduler admits them into the shared buffer and sends them
// on the stream behind time, engineering, spectrum and waveform packets. Control holds the
// one configuration struct that every unit reads. The reports that count in FLUX also
// leave on the burst feed, and a burst trigger comes back as a time packet and a snapshot
// candidate.
module hdq_top
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [INSTANCE_ID_WIDTH-1:0] instance_id,

    // ADC deserializer, four lanes of four interleaved channels
    input logic [NUM_LANES-1:0][ADC_WIDTH-1:0] adc_data,
    input logic [NUM_LANES-1:0]                adc_ovr,
    input logic [NUM_LANES-1:0]                adc_frame,
    input logic [NUM_LANES-1:0]                adc_valid,

    // Time references
    input logic                 pps_async,
    input logic                 utc_valid,
    input logic [UTC_WIDTH-1:0] utc_word,

    // APB4 slave
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [  APB_PROT_WIDTH-1:0] pprot,
    output logic [  APB_DATA_WIDTH-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,

    // AXI4-Stream master
    output logic [STREAM_WIDTH-1:0] tdata,
    output logic                    tvalid,
    input  logic                    tready,
    output logic                    tlast,

    output logic irq,

    // Burst trigger block
    output hdq_burst_feed_t    burst_feed,
    input  hdq_burst_trigger_t burst_trigger
);

  logic                                                         rst_n_sync;

  hdq_apb_req_t                                                 apb_req;
  hdq_apb_rsp_t                                                 apb_rsp;
  hdq_cfg_t                                                     cfg;
  hdq_command_t                                                 command;
  hdq_status_t                                                  status;
  hdq_time_t                                                    time_code;

  logic             [      NUM_CHANNELS-1:0]                    commit_restart;
  logic             [      NUM_CHANNELS-1:0]                    force_apply;

  logic             [         NUM_LANES-1:0]                    frame_seen;
  logic             [         NUM_LANES-1:0][   SLOT_WIDTH-1:0] lane_delay;
  logic             [         NUM_LANES-1:0]                    lane_locked;
  logic             [         NUM_LANES-1:0]                    align_error;
  logic             [         NUM_LANES-1:0]                    pattern_error;
  logic                                                         frame_locked;
  logic             [        SLOT_WIDTH-1:0]                    frame_phase;
  logic                                                         frame_end;

  hdq_report_t      [         NUM_LANES-1:0]                    lane_report;
  hdq_ch_status_t   [         NUM_LANES-1:0]                    lane_status;
  logic             [      NUM_CHANNELS-1:0][ SAMPLE_WIDTH-1:0] baseline;
  hdq_report_t      [         NUM_LANES-1:0]                    admit_report;
  logic             [      NUM_CHANNELS-1:0]                    merged_inc;
  logic             [      NUM_CHANNELS-1:0]                    vetoed_inc;

  hdq_count_inc_t   [      NUM_CHANNELS-1:0]                    count_inc;
  hdq_cnt_req_t                                                 cnt_req;
  hdq_cnt_rsp_t                                                 cnt_rsp;

  hdq_word_t                                                    time_word;
  logic                                                         time_ready;
  hdq_word_t                                                    eng_word;
  logic                                                         eng_ready;
  logic                                                         eng_pending;
  logic                                                         eng_grant;
  logic             [   TIME_DROP_WIDTH-1:0]                    time_fifo_drops;
  logic                                                         eng_merged;
  hdq_word_t                                                    spec_word;
  hdq_spec_status_t                                             spec_status;
  logic                                                         ms_tick;
  logic             [      NUM_CHANNELS-1:0][COUNTER_WIDTH-1:0] live_count;
  logic             [      NUM_CHANNELS-1:0]                    settings_take;
  logic                                                         spec_ready;
  logic                                                         spec_sent;
  logic                                                         feed_change;
  snap_tap_e                                                    snap_tap_select;
  hdq_snap_tap_t    [         NUM_LANES-1:0]                    snap_tap;
  hdq_snap_open_t   [         NUM_LANES-1:0]                    snap_open;
  hdq_snap_cmd_t                                                snap_cmd;
  hdq_snap_prescale_t                                           snap_prescale;
  hdq_snap_status_t                                             snap_status;
  hdq_wave_word_t                                               wave_word;
  logic                                                         wave_ready;
  logic                                                         wave_sent;

  logic             [        TIME_WIDTH-1:0]                    time_now;
  logic             [  PPS_PERIOD_WIDTH-1:0]                    pps_period;

  hdq_enq_req_t                                                 enq_req;
  logic                                                         enq_ready;
  hdq_deq_req_t                                                 deq_req;
  logic                                                         deq_ready;
  hdq_deq_rsp_t                                                 deq_rsp;
  logic                                                         buffer_flush;
  logic                                                         buffer_ready;
  logic                                                         list_reset;
  logic             [SINGLE_ERROR_WIDTH-1:0]                    single_errors;
  logic                                                         double_error;
  logic                                                         sched_idle;
  logic                                                         flush_busy;
  logic             [       COUNT_WIDTH-1:0]                    free_count;
  logic             [      NUM_CHANNELS-1:0][  COUNT_WIDTH-1:0] list_count;

  // Reset release
  hdq_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Frame lock across the lanes
  hdq_frame_align u_frame_align (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .adc_valid   (adc_valid),
      .frame_seen  (frame_seen),
      .realign     (command.realign),
      .lane_delay  (lane_delay),
      .lane_locked (lane_locked),
      .align_error (align_error),
      .frame_locked(frame_locked),
      .frame_phase (frame_phase),
      .frame_end   (frame_end)
  );

  // Lanes
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    hdq_lane #(
        .LANE(lane)
    ) u_lane (
        .clk           (clk),
        .rst_n         (rst_n_sync),
        .adc_data      (adc_data[lane]),
        .adc_ovr       (adc_ovr[lane]),
        .adc_frame     (adc_frame[lane]),
        .adc_valid     (adc_valid[lane]),
        .frame_seen    (frame_seen[lane]),
        .lane_delay    (lane_delay[lane]),
        .lane_locked   (lane_locked[lane]),
        .pattern_error (pattern_error[lane]),
        .cfg           (cfg),
        .acq_enable    (command.acq_enable),
        .test_pattern  (command.test_pattern[lane]),
        .ch_restart    (commit_restart[lane*NUM_SLOTS+:NUM_SLOTS]),
        .force_apply   (force_apply[lane*NUM_SLOTS+:NUM_SLOTS]),
        .time_code     (time_code),
        .report        (lane_report[lane]),
        .status        (lane_status[lane]),
        .baseline      (baseline[lane*NUM_SLOTS+:NUM_SLOTS]),
        .tap_select    (snap_tap_select),
        .tap           (snap_tap[lane]),
        .open_candidate(snap_open[lane])
    );
  end

  // Pairing and veto
  hdq_pairveto u_pairveto (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .cfg         (cfg),
      .lane_report (lane_report),
      .lane_status (lane_status),
      .admit_report(admit_report),
      .merged_inc  (merged_inc),
      .vetoed_inc  (vetoed_inc)
  );

  // Time base
  hdq_timebase u_timebase (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .frame_locked   (frame_locked),
      .frame_phase    (frame_phase),
      .frame_end      (frame_end),
      .pps_async      (pps_async),
      .utc_valid      (utc_valid),
      .utc_word       (utc_word),
      .burst_trigger  (burst_trigger),
      .burst_enable   (command.burst_enable),
      .time_set       (command.time_set),
      .time_load      (command.time_load),
      .time_code      (time_code),
      .time_now       (time_now),
      .pps_period     (pps_period),
      .time_word      (time_word),
      .time_ready     (time_ready),
      .time_fifo_drops(time_fifo_drops)
  );

  // Rates, live time and engineering packets
  hdq_rates u_rates (
      .clk        (clk),
      .rst_n      (rst_n_sync),
      .cfg        (cfg),
      .time_code  (time_code),
      .count_inc  (count_inc),
      .merged_inc (merged_inc),
      .vetoed_inc (vetoed_inc),
      .lane_status(lane_status),
      .baseline   (baseline),
      .status     (status),
      .free_count (free_count),
      .cnt_req    (cnt_req),
      .cnt_rsp    (cnt_rsp),
      .eng_pending(eng_pending),
      .eng_grant  (eng_grant),
      .eng_word   (eng_word),
      .eng_ready  (eng_ready),
      .eng_merged (eng_merged),
      .ms_tick    (ms_tick),
      .live_count (live_count)
  );

  // Event buffer
  hdq_evbuf #(
      .ENTRIES  (BUFFER_ENTRIES),
      .CHANNELS (NUM_CHANNELS),
      .enq_req_t(hdq_enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(hdq_deq_rsp_t)
  ) u_evbuf (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .deq_req      (deq_req),
      .deq_ready    (deq_ready),
      .deq_rsp      (deq_rsp),
      .flush        (buffer_flush),
      .ready        (buffer_ready),
      .free_count   (free_count),
      .list_count   (list_count),
      .list_reset   (list_reset),
      .single_errors(single_errors),
      .double_error (double_error)
  );

  // Admission, scheduling and the stream
  hdq_sched #(
      .ENTRIES  (BUFFER_ENTRIES),
      .CHANNELS (NUM_CHANNELS),
      .enq_req_t(hdq_enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(hdq_deq_rsp_t)
  ) u_sched (
      .clk         (clk),
      .rst_n       (rst_n_sync),
      .cfg         (cfg),
      .instance_id (instance_id),
      .flush       (command.flush),
      .report      (admit_report),
      .count_inc   (count_inc),
      .enq_req     (enq_req),
      .enq_ready   (enq_ready),
      .deq_req     (deq_req),
      .deq_ready   (deq_ready),
      .deq_rsp     (deq_rsp),
      .buffer_flush(buffer_flush),
      .buffer_ready(buffer_ready),
      .free_count  (free_count),
      .list_count  (list_count),
      .list_reset  (list_reset),
      .time_word   (time_word),
      .time_ready  (time_ready),
      .eng_pending (eng_pending),
      .eng_grant   (eng_grant),
      .eng_word    (eng_word),
      .eng_ready   (eng_ready),
      .spec_word   (spec_word),
      .spec_ready  (spec_ready),
      .spec_sent   (spec_sent),
      .wave_word   (wave_word),
      .wave_ready  (wave_ready),
      .wave_sent   (wave_sent),
      .idle        (sched_idle),
      .flush_busy  (flush_busy),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast)
  );

  // Energy spectra, counted from the reports that reach admission
  hdq_spectra u_spectra (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .spec_cfg     (cfg.sys.spec),
      .time_code    (time_code),
      .ms_tick      (ms_tick),
      .report       (admit_report),
      .live_count   (live_count),
      .settings_take(settings_take),
      .spec_word    (spec_word),
      .spec_ready   (spec_ready),
      .spec_sent    (spec_sent),
      .spec_status  (spec_status)
  );

  // Waveform snapshots from the lane taps
  hdq_snap u_snap (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .snap_cfg     (cfg.sys.snap),
      .snap_cmd     (snap_cmd),
      .snap_prescale(snap_prescale),
      .time_code    (time_code),
      .tap          (snap_tap),
      .open         (snap_open),
      .tap_select   (snap_tap_select),
      .settings_take(settings_take),
      .test_pattern (command.test_pattern),
      .realign      (command.realign),
      .burst_trigger(burst_trigger),
      .wave_word    (wave_word),
      .wave_ready   (wave_ready),
      .wave_sent    (wave_sent),
      .snap_status  (snap_status)
  );

  // Burst trigger feed
  hdq_feed u_feed (
      .clk          (clk),
      .rst_n        (rst_n_sync),
      .report       (admit_report),
      .bin_map      (cfg.sys.spec.bin_map),
      .acq_enable   (command.acq_enable),
      .test_pattern (command.test_pattern),
      .lane_locked  (lane_locked),
      .adc_valid    (adc_valid),
      .settings_take(settings_take),
      .feed_change  (feed_change),
      .feed         (burst_feed)
  );

  // Status into control
  always_comb begin
    status                 = '0;
    status.lane_locked     = lane_locked;
    status.align_error     = align_error;
    status.pattern_error   = pattern_error;
    status.buffer_ready    = buffer_ready;
    status.flush_busy      = flush_busy;
    status.single_errors   = single_errors;
    status.double_error    = double_error;
    status.time_fifo_drops = time_fifo_drops;
    status.eng_merged      = eng_merged;
    status.pipeline_empty  = sched_idle;
    status.spec            = spec_status;
    status.burst_trigger   = burst_trigger.valid;
  end

  // Control and configuration
  assign apb_req = '{
          psel: psel,
          penable: penable,
          pwrite: pwrite,
          paddr: paddr,
          pwdata: pwdata,
          pstrb: pstrb,
          pprot: pprot
      };

  hdq_ctrl #(
      .apb_req_t(hdq_apb_req_t),
      .apb_rsp_t(hdq_apb_rsp_t)
  ) u_ctrl (
      .clk          (clk),
      .rst_n        (rst_n_sync),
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
      .ch_restart   (commit_restart),
      .force_apply  (force_apply),
      .settings_take(settings_take),
      .feed_change  (feed_change),
      .irq          (irq)
  );

  assign prdata  = apb_rsp.prdata;
  assign pready  = apb_rsp.pready;
  assign pslverr = apb_rsp.pslverr;

`ifndef SYNTHESIS
  // Each lane report reaches admission on its own lane a fixed time later, unless
  // pairing absorbs it or the veto discards it, and either is counted. Admission
  // decodes the channel within the lane it arrives on.
  localparam int unsigned VetoLatency = VETO_REPORT_DELAY + 1;

  // A feed entry shows exactly each FLUX increment of its lane, one cycle after it
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_feed_assert
    localparam int unsigned Lane = channel / NUM_SLOTS;
    localparam int unsigned Slot = channel % NUM_SLOTS;

    a_feed_is_flux :
    assert property (@(posedge clk) disable iff (!rst_n_sync) $past(
        count_inc[channel].flux
    ) == (burst_feed.lane[Lane].valid && burst_feed.lane[Lane].slot == SLOT_WIDTH'(Slot)))
    else $error("hdq_top: burst feed and FLUX of channel %0d disagree", channel);
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert
    logic [  VetoLatency-1:0]                    sent_valid;
    logic [  VetoLatency-1:0][CHANNEL_WIDTH-1:0] sent_channels;
    logic [CHANNEL_WIDTH-1:0]                    sent_channel;

    always_ff @(posedge clk or negedge rst_n_sync) begin
      if (!rst_n_sync) begin
        sent_valid    <= '0;
        sent_channels <= '0;
      end else begin
        sent_valid    <= {sent_valid[VetoLatency-2:0], lane_report[lane].valid};
        sent_channels <= {sent_channels[VetoLatency-2:0], lane_report[lane].event_data.channel};
      end
    end

    assign sent_channel = sent_channels[VetoLatency-1];

    a_report_reaches_admission :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      sent_valid[VetoLatency-1]
        |-> admit_report[lane].valid && admit_report[lane].event_data.channel == sent_channel
          || !admit_report[lane].valid && (vetoed_inc[sent_channel] || merged_inc[sent_channel]))
    else
      $error(
          "hdq_top: report of channel %0d lost between lane %0d and admission", sent_channel, lane
      );

    a_admission_from_lane :
    assert property (@(posedge clk) disable iff (!rst_n_sync)
      admit_report[lane].valid |-> sent_valid[VetoLatency-1]
        && admit_report[lane].event_data.channel[CHANNEL_WIDTH-1:SLOT_WIDTH] == LANE_WIDTH'(lane))
    else
      $error(
          "hdq_top: admission lane %0d got channel %0d with no lane report",
          lane,
          admit_report[lane].event_data.channel
      );
  end
`endif

endmodule
