// Proof harness of the classifier: saturation hold-off, saturated closes and class
module hdq_trigger_formal
  import hdq_pkg::*;
#(
    // A forced apply ends the hold-off, so the hold-off checks run only without one
    parameter bit ALLOW_FORCE = 1'b0,
    // Samples from the qualification to the earliest report, shortened for covers
    parameter int unsigned PARTNER_REACH = PAIR_REACH
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic [SLOT_WIDTH-1:0] slot_start,
    input logic                  sample_valid,
    input logic [           1:0] level,
    input logic                  saturated,
    input logic                  settled,
    input logic                  acq_enable,
    input logic [ NUM_SLOTS-1:0] ch_restart,
    input logic [ NUM_SLOTS-1:0] force_apply,

    // Settings, held for the whole trace
    input logic [1:0] rise_qual,
    input logic [1:0] fall_qual,
    input logic [2:0] sat_holdoff,
    input logic [4:0] normal_deadtime,
    input logic [5:0] max_duration,
    input logic [1:0] peak_delay,
    input logic [1:0] veto_window
);

  localparam int unsigned TriggerLatency = 4;
  localparam int unsigned PulseLatency = 4;
  localparam int unsigned OffsetWidth = 8;
  // The timing window, and the latest report age that the report point can reach past
  // a close with these settings: q + PARTNER_REACH with RISE_QUAL up to 3, which also
  // covers o + CFD_WINDOW + 1, PEAK_DELAY and the veto window
  localparam int unsigned CfdWindow = PARTNER_REACH;
  localparam int unsigned ReportReach = PARTNER_REACH + 2 > 8 ? PARTNER_REACH + 2 : 8;
  localparam int unsigned HistoryWidth = 3;
  localparam logic signed [SAMPLE_WIDTH-1:0] ThresholdLow = 16'sd20;
  localparam logic signed [SAMPLE_WIDTH-1:0] ThresholdHigh = 16'sd40;
  localparam logic signed [SAMPLE_WIDTH-1:0] FastBelow = 16'sd0;
  localparam logic signed [SAMPLE_WIDTH-1:0] FastBetween = 16'sd30;
  localparam logic signed [SAMPLE_WIDTH-1:0] FastAbove = 16'sd100;

  typedef logic [OffsetWidth-1:0] offset_t;

  typedef struct packed {
    logic [1:0] rise_qual;
    logic [1:0] fall_qual;
    logic [2:0] sat_holdoff;
    logic [4:0] normal_deadtime;
    logic [5:0] max_duration;
    logic [1:0] peak_delay;
    logic [1:0] veto_window;
  } settings_t;

  settings_t settings;
  settings_t settings_last;

  assign settings = '{
          rise_qual: rise_qual,
          fall_qual: fall_qual,
          sat_holdoff: sat_holdoff,
          normal_deadtime: normal_deadtime,
          max_duration: max_duration,
          peak_delay: peak_delay,
          veto_window: veto_window
      };

  always_ff @(posedge clk) settings_last <= settings;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  hdq_cfg_t       cfg;
  hdq_time_t      time_code;
  hdq_shaped_t    shaped;
  hdq_gate_t      gate;
  hdq_trig_t      trig;
  hdq_cfd_t       cfd;
  hdq_ch_status_t status;
  hdq_report_t    report;

  always_comb begin
    cfg = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel]                 = CH_CFG_RESET;
      cfg.ch[channel].thr_lo          = ThresholdLow;
      cfg.ch[channel].thr_hi          = ThresholdHigh;
      cfg.ch[channel].rise            = 8'd1;
      cfg.ch[channel].flat            = 8'd0;
      cfg.ch[channel].rise_qual       = 8'(rise_qual);
      cfg.ch[channel].fall_qual       = 8'(fall_qual);
      cfg.ch[channel].normal_deadtime = 16'(normal_deadtime);
      cfg.ch[channel].sat_holdoff     = 16'(sat_holdoff);
      cfg.ch[channel].max_duration    = 16'(max_duration);
      cfg.ch[channel].peak_delay      = 10'(peak_delay);
      cfg.ch[channel].pileup_guard    = 8'd0;
      cfg.ch[channel].veto_window     = 10'(veto_window);
      cfg.ch[channel].cfd_window      = 8'(CfdWindow);
    end
  end

  // Slots in order from any start, one a cycle, and a sample count that steps after slot 3
  logic [SLOT_WIDTH-1:0] slot;
  logic [STIME_LSB_WIDTH+HALF_TIME_WIDTH-1:0] sample_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot         <= slot_start;
      sample_count <= '0;
    end else begin
      slot <= slot + 1'b1;
      if (slot == SLOT_WIDTH'(NUM_SLOTS - 1)) begin
        sample_count <= sample_count + 1'b1;
      end
    end
  end

  // The trigger reads the fast filter only through its two threshold compares, so three
  // levels stand for every value. The trapezoid is held at zero, since no property
  // reads the energy.
  logic signed [SAMPLE_WIDTH-1:0] fast;

  assign fast = (level == 2'd0) ? FastBelow : (level == 2'd1) ? FastBetween : FastAbove;

  always_comb begin
    time_code              = '0;
    time_code.sample_count = TIME_WIDTH'(sample_count);
    shaped                 = '0;
    shaped.valid           = sample_valid;
    shaped.slot            = slot;
    shaped.index           = sample_count[INDEX_WIDTH-1:0];
    shaped.fast            = fast;
    shaped.saturated       = sample_valid && saturated;
    shaped.settled         = settled;
    shaped.acq             = acq_enable;
  end

  hdq_trigger #(
      .LANE         (0),
      .PARTNER_REACH(PARTNER_REACH)
  ) u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .ch_restart (ch_restart),
      .force_apply(force_apply),
      .time_code  (time_code),
      .shaped     (shaped),
      .gate       (gate),
      .trig       (trig),
      .status     (status)
  );

  // No property reads the timing, so every report goes without a crossing. The
  // marks keep the pulse stage's alignment check satisfied in simulation.
  logic [PULSE_LATENCY-2:0]                 cfd_valid_last;
  logic [PULSE_LATENCY-2:0][SLOT_WIDTH-1:0] cfd_slot_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfd_valid_last <= '0;
      cfd_slot_last  <= '0;
    end else begin
      cfd_valid_last <= {cfd_valid_last[PULSE_LATENCY-3:0], trig.valid};
      cfd_slot_last  <= {cfd_slot_last[PULSE_LATENCY-3:0], trig.slot};
    end
  end

  always_comb begin
    cfd       = '0;
    cfd.valid = cfd_valid_last[PULSE_LATENCY-2];
    cfd.slot  = cfd_slot_last[PULSE_LATENCY-2];
  end

  hdq_pulse #(
      .LANE(0)
  ) u_pulse (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .trig  (trig),
      .cfd   (cfd),
      .report(report)
  );

  m_settings_held :
  assume property (@(posedge clk) disable iff (!rst_n) settings == settings_last);
  m_settings_legal :
  assume property (@(posedge clk) disable iff (!rst_n)
      rise_qual != '0 && fall_qual != '0 && sat_holdoff != '0 && normal_deadtime != '0
      && max_duration != '0);
  m_force :
  assume property (@(posedge clk) disable iff (!rst_n) ALLOW_FORCE || force_apply == '0);

  // Port samples, delayed to meet the trigger's status of the same sample
  logic [TriggerLatency-1:0] delay_valid;
  logic [TriggerLatency-1:0][SLOT_WIDTH-1:0] delay_slot;
  logic [TriggerLatency-1:0] delay_saturated;
  logic sample_seen;
  logic [SLOT_WIDTH-1:0] slot_seen;
  logic saturated_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      delay_valid     <= '0;
      delay_slot      <= '0;
      delay_saturated <= '0;
    end else begin
      delay_valid     <= {delay_valid[TriggerLatency-2:0], sample_valid};
      delay_slot      <= {delay_slot[TriggerLatency-2:0], slot};
      delay_saturated <= {delay_saturated[TriggerLatency-2:0], shaped.saturated};
    end
  end

  assign sample_seen    = delay_valid[TriggerLatency-1];
  assign slot_seen      = delay_slot[TriggerLatency-1];
  assign saturated_seen = delay_saturated[TriggerLatency-1];

  // Reference hold-off and saturation history per channel, in valid samples of the
  // channel. Bit 0 of the history is the sample whose status is out now.
  offset_t [NUM_SLOTS-1:0] holdoff_left;
  logic [NUM_SLOTS-1:0][HistoryWidth-1:0] recent_saturated;
  logic status_holdoff;
  logic [HistoryWidth-1:0] history_now;

  assign status_holdoff = sample_seen && (saturated_seen || holdoff_left[slot_seen] != '0);
  assign history_now = {recent_saturated[slot_seen][HistoryWidth-2:0], saturated_seen};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      holdoff_left     <= '0;
      recent_saturated <= '0;
    end else if (sample_seen) begin
      recent_saturated[slot_seen] <= history_now;
      if (saturated_seen) begin
        holdoff_left[slot_seen] <= OffsetWidth'(sat_holdoff) - 1'b1;
      end else if (holdoff_left[slot_seen] != '0) begin
        holdoff_left[slot_seen] <= holdoff_left[slot_seen] - 1'b1;
      end
    end
  end

  // Saturation of each open event, from its open sample o on
  //
  // The status of the qualifying sample names the event, and the open sample lies
  // RISE_QUAL - 1 samples earlier, so the first saturated sample at or after o is
  // found in the recent history of the channel.
  logic [NUM_SLOTS-1:0] tracking;
  offset_t [NUM_SLOTS-1:0] since_open;
  logic [NUM_SLOTS-1:0] event_saturated;
  offset_t [NUM_SLOTS-1:0] first_saturated;
  logic [HistoryWidth-1:0] history_in_run;
  logic run_saturated;
  offset_t run_first;

  always_comb begin
    history_in_run = '0;
    run_first = '0;
    for (int age = 0; age < HistoryWidth; age++) begin
      if (age < 32'(rise_qual)) begin
        history_in_run[age] = history_now[age];
      end
    end
    run_saturated = history_in_run != '0;
    for (int age = 0; age < HistoryWidth; age++) begin
      if (history_in_run[age]) begin
        run_first = OffsetWidth'(32'(rise_qual) - 1 - age);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracking        <= '0;
      since_open      <= '0;
      event_saturated <= '0;
      first_saturated <= '0;
    end else begin
      if (status.valid) begin
        if (status.event_open) begin
          tracking[slot_seen]        <= 1'b1;
          since_open[slot_seen]      <= OffsetWidth'(rise_qual);
          event_saturated[slot_seen] <= run_saturated;
          first_saturated[slot_seen] <= run_first;
        end else if (tracking[slot_seen]) begin
          if (since_open[slot_seen] != '1) begin
            since_open[slot_seen] <= since_open[slot_seen] + 1'b1;
          end
          if (!event_saturated[slot_seen] && saturated_seen) begin
            event_saturated[slot_seen] <= 1'b1;
            first_saturated[slot_seen] <= since_open[slot_seen];
          end
        end
      end
      if (trig.valid && trig.report) begin
        tracking[trig.slot] <= 1'b0;
      end
    end
  end

  // Expected class of each report, four cycles ahead of the pulse stage's output
  logic expect_saturated;
  logic [PulseLatency-1:0] expect_class_valid;
  logic [PulseLatency-1:0] expect_class_saturated;

  assign expect_saturated = event_saturated[trig.slot]
      && 32'(first_saturated[trig.slot]) <= 32'(trig.duration);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_class_valid     <= '0;
      expect_class_saturated <= '0;
    end else begin
      expect_class_valid <= {expect_class_valid[PulseLatency-2:0], trig.valid && trig.report};
      expect_class_saturated <= {expect_class_saturated[PulseLatency-2:0], expect_saturated};
    end
  end

  // Properties
  logic reported;
  logic report_saturated;

  assign reported = trig.valid && trig.report;
  assign report_saturated = reported && trig.saturated;

  a_status_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      status.valid == delay_valid[TriggerLatency-1]
      && (!status.valid || status.slot == delay_slot[TriggerLatency-1]));

  // No sample in a hold-off is live, and the baseline sees exactly the hold-off
  if (!ALLOW_FORCE) begin : g_holdoff
    a_holdoff_not_live :
    assert property (@(posedge clk) disable iff (!rst_n) !(status.live && status_holdoff));
    a_holdoff_gate :
    assert property (@(posedge clk) disable iff (!rst_n)
        !status.valid || gate.holdoff == status_holdoff);
  end

  // State the induction needs: the channel state and every copy of it in flight
  // agree with the reference, and the pipeline carries the delayed port samples
  if (!ALLOW_FORCE) begin : g_holdoff_state
    for (genvar channel = 0; channel < NUM_SLOTS; channel++) begin : g_channel
      a_holdoff_state :
      assert property (@(posedge clk) disable iff (!rst_n)
          u_trigger.state_q[channel].holdoff_left == 16'(holdoff_left[channel])
          && 32'(holdoff_left[channel]) < 32'(sat_holdoff));
    end

    a_no_force_in_flight :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_trigger.force_req_q == '0 && !u_trigger.read_q.force_close
        && !u_trigger.s1_q.force_close && !u_trigger.s2_q.force_close);
  end

  // Event state of each channel against the reference, for the close and class checks
  for (genvar channel = 0; channel < NUM_SLOTS; channel++) begin : g_event_state
    logic                    pending;
    logic                    event_open;
    logic                    in_fall_run;
    logic                    saturated_to_fall;
    logic [HistoryWidth-1:0] run_mask;
    logic [HistoryWidth-1:0] run_history;

    assign pending = u_trigger.state_q[channel].pending;
    assign event_open = pending && !u_trigger.state_q[channel].event_closed;
    assign in_fall_run = u_trigger.state_q[channel].run != '0;
    assign saturated_to_fall = event_saturated[channel]
        && 16'(first_saturated[channel]) <= u_trigger.state_q[channel].duration;
    assign run_mask = HistoryWidth'((1 << u_trigger.state_q[channel].run) - 1);
    assign run_history = recent_saturated[channel] & run_mask;

    a_tracking :
    assert property (@(posedge clk) disable iff (!rst_n)
        tracking[channel] == (pending || (reported && trig.slot == SLOT_WIDTH'(channel)))
        && (!pending || u_trigger.state_q[channel].event_age == 16'(since_open[channel])));
    a_event_open_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !event_open || (u_trigger.state_q[channel].open && u_trigger.state_q[channel].is_event
          && u_trigger.state_q[channel].open_age == 16'(since_open[channel])
          && 32'(since_open[channel]) <= 32'(max_duration) + 32'(rise_qual)
          && (!event_saturated[channel] || first_saturated[channel] < since_open[channel])));
    a_event_open_saturation :
    assert property (@(posedge clk) disable iff (!rst_n)
        !event_open || (in_fall_run
          ? (u_trigger.state_q[channel].open_saturated == saturated_to_fall
            && (saturated_to_fall
              || u_trigger.state_q[channel].fall_saturated == event_saturated[channel])
            && u_trigger.state_q[channel].duration < u_trigger.state_q[channel].open_age
            && u_trigger.state_q[channel].open_age
              == u_trigger.state_q[channel].duration + 16'(u_trigger.state_q[channel].run)
            && (!saturated_to_fall || 32'(u_trigger.state_q[channel].duration) >= 32'(sat_holdoff)))
          : (u_trigger.state_q[channel].open_saturated == event_saturated[channel]
            && !u_trigger.state_q[channel].fall_saturated)));
    a_event_closed_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        !pending || event_open || (
          !u_trigger.state_q[channel].is_event
          && (u_trigger.state_q[channel].open || !in_fall_run
            || !u_trigger.state_q[channel].candidate_live)
          && u_trigger.state_q[channel].event_saturated == saturated_to_fall
          && u_trigger.state_q[channel].duration < 16'(since_open[channel])
          && 32'(since_open[channel]) <= 32'(max_duration) + ReportReach + 32'(rise_qual)
          && (u_trigger.state_q[channel].event_forced || !saturated_to_fall
            || 32'(u_trigger.state_q[channel].duration) >= 32'(sat_holdoff))));
    a_rise_run_state :
    assert property (@(posedge clk) disable iff (!rst_n)
        u_trigger.state_q[channel].open
          ? (32'(u_trigger.state_q[channel].run) < 32'(fall_qual)
            && u_trigger.state_q[channel].is_event == event_open) : (
          !u_trigger.state_q[channel].is_event && !u_trigger.state_q[channel].fall_saturated
          && (!in_fall_run || (32'(u_trigger.state_q[channel].run) < 32'(rise_qual)
            && u_trigger.state_q[channel].open_age == 16'(u_trigger.state_q[channel].run)
            && u_trigger.state_q[channel].open_saturated == (run_history != '0)))));
  end

  a_pipeline_samples :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_trigger.in_q.valid == delay_valid[0] && u_trigger.read_q.valid == delay_valid[1]
      && u_trigger.s1_q.valid == delay_valid[2] && u_trigger.s2_q.valid == delay_valid[3]
      && u_trigger.in_q.slot == delay_slot[0] && u_trigger.read_q.slot == delay_slot[1]
      && u_trigger.s1_q.slot == delay_slot[2] && u_trigger.s2_q.slot == delay_slot[3]
      && u_trigger.in_q.saturated == delay_saturated[0]
      && u_trigger.read_q.saturated == delay_saturated[1]
      && u_trigger.s1_q.saturated == delay_saturated[2]
      && u_trigger.s2_q.saturated == delay_saturated[3]);
  a_pipeline_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_trigger.read_q.valid || u_trigger.read_q.state == u_trigger.state_q[u_trigger.read_q.slot])
      && (!u_trigger.s1_q.valid || u_trigger.s1_q.state == u_trigger.state_q[u_trigger.s1_q.slot])
      && (!u_trigger.s2_q.valid || u_trigger.s2_q.state == u_trigger.state_q[u_trigger.s2_q.slot]));
  a_pipeline_settings :
  assert property (@(posedge clk) disable iff (!rst_n)
      (!u_trigger.read_q.valid || u_trigger.read_q.cfg.sat_holdoff == 16'(sat_holdoff))
      && (!u_trigger.s1_q.valid || u_trigger.s1_q.holdoff_load == 16'(sat_holdoff) - 16'd1)
      && (!u_trigger.s2_q.valid || u_trigger.s2_q.holdoff_load == 16'(sat_holdoff) - 16'd1));

  // A saturated event closes no earlier than o + SAT_HOLDOFF unless forced
  a_saturated_close :
  assert property (@(posedge clk) disable iff (!rst_n)
      !report_saturated || trig.forced_close || 32'(trig.duration) >= 32'(sat_holdoff));

  // The trigger and the pulse stage both call a saturated event SATURATED
  a_reported_tracked :
  assert property (@(posedge clk) disable iff (!rst_n) !reported || tracking[trig.slot]);
  a_saturated_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      !reported || trig.saturated == expect_saturated);
  a_saturated_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      !report.valid || expect_class_valid[PulseLatency-1] && (
        (report.event_data.event_class == CLASS_SATURATED) == expect_class_saturated[PulseLatency-1]));

  c_saturated_report :
  cover property (@(posedge clk) disable iff (!rst_n)
      report.valid && report.event_data.event_class == CLASS_SATURATED
      && !report.event_data.flags.forced_close);
  c_late_saturation :
  cover property (@(posedge clk) disable iff (!rst_n)
      report_saturated && !trig.forced_close && first_saturated[trig.slot] != '0);
  c_holdoff_ends_live :
  cover property (@(posedge clk) disable iff (!rst_n)
      status.live && recent_saturated[slot_seen] != '0 && sat_holdoff > 3'd1);

  logic unused;
  assign unused = ^{gate, status, report, status_holdoff};

endmodule
