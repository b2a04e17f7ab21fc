// Pulse height, class and event report for the four channels of a lane.
// For each channel we keep the trapezoid of the sample before the open and at the
// flat-top sample, captured on the trigger's record and peak strobes. When the
// trigger marks the report point, the energy, class and payload are formed over
// three more stages, the constant-fraction time joins in the last one, and the
// report leaves the lane.
module hdq_pulse
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input  hdq_cfg_t    cfg,
    input  hdq_trig_t   trig,
    input  hdq_cfd_t    cfd,
    output hdq_report_t report
);

  localparam logic [LANE_WIDTH-1:0] LANE_ID = LANE_WIDTH'(LANE);
  localparam logic signed [TRAP_WIDTH-1:0] ENERGY_MAX = TRAP_WIDTH'((1 << ENERGY_WIDTH) - 1);
  localparam int unsigned HALF_TRAP = TRAP_WIDTH / 2;

  typedef logic signed [TRAP_WIDTH-1:0] trap_t;

  // Report pipeline, P1 to P3
  typedef struct packed {
    logic                          valid;
    logic                          early;
    logic [SLOT_WIDTH-1:0]         slot;
    event_class_e                  event_class;
    logic                          piled_up;
    logic                          forced_close;
    logic [DURATION_WIDTH-1:0]     duration;
    logic [EVENT_TIME_WIDTH-1:0]   open_time;
    logic [ENERGY_SHIFT_WIDTH-1:0] energy_shift;
  } report_info_t;

  trap_t                               last_trap_q    [NUM_SLOTS];
  trap_t                               base_trap_q    [NUM_SLOTS];
  trap_t                               peak_trap_q    [NUM_SLOTS];
  logic         [EVENT_TIME_WIDTH-1:0] open_time_q    [NUM_SLOTS];
  logic         [       NUM_SLOTS-1:0] peak_seen_q;

  report_info_t                        p1_q;
  report_info_t                        p2_q;
  report_info_t                        p3_q;
  trap_t                               p1_base_q;
  trap_t                               p1_peak_q;
  logic         [       HALF_TRAP-1:0] p2_low_q;
  logic                                p2_borrow_q;
  logic         [       HALF_TRAP-1:0] p2_peak_high_q;
  logic         [       HALF_TRAP-1:0] p2_base_high_q;
  trap_t                               p3_shifted_q;

  // P0: record capture
  hdq_ch_cfg_t                         p0_cfg;
  report_info_t                        p0_info;
  event_class_e                        p0_class;

  assign p0_cfg = cfg.ch[LANE*NUM_SLOTS+32'(trig.slot)];

  always_ff @(posedge clk) begin
    if (trig.valid) begin
      last_trap_q[trig.slot] <= trig.trap;
      if (trig.record_start) begin
        base_trap_q[trig.slot] <= last_trap_q[trig.slot];
        open_time_q[trig.slot] <= trig.sample_time;
      end
      if (trig.peak) begin
        peak_trap_q[trig.slot] <= trig.trap;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_seen_q <= '0;
    end else if (trig.valid && (trig.record_start || trig.peak)) begin
      peak_seen_q[trig.slot] <= trig.peak;
    end
  end

  // Table 1 of the reference document
  always_comb begin
    if (trig.saturated) begin
      p0_class = CLASS_SATURATED;
    end else if (trig.duration >= p0_cfg.normal_deadtime) begin
      p0_class = CLASS_ULTRAWIDE;
    end else begin
      p0_class = CLASS_NORMAL;
    end
  end

  // The settings are read here, four cycles after the trigger read its own for the
  // same sample. They still belong to the event, because control cannot apply a
  // new set before the next sample's status has left the trigger, three cycles on.
  always_comb begin
    p0_info              = '0;
    p0_info.valid        = trig.valid && trig.report;
    p0_info.early        = trig.report_early;
    p0_info.slot         = trig.slot;
    p0_info.event_class  = p0_class;
    p0_info.piled_up     = trig.piled_up;
    p0_info.forced_close = trig.forced_close;
    p0_info.duration     = trig.duration;
    p0_info.open_time    = open_time_q[trig.slot];
    p0_info.energy_shift = p0_cfg.energy_shift;
  end

  // A forced apply can report before the flat-top sample, and then the latest
  // trapezoid stands in for it. A flat-top strobe in the report cycle itself is not
  // taken over a stored one, because a forced apply's new PEAK_DELAY can raise a
  // second strobe on the apply sample.
  always_ff @(posedge clk) begin
    p1_base_q <= base_trap_q[trig.slot];
    if (peak_seen_q[trig.slot]) begin
      p1_peak_q <= peak_trap_q[trig.slot];
    end else begin
      p1_peak_q <= trig.trap;
    end
  end

  // P1 and P2: height modulo 2^40, split in two halves so that no stage holds a
  // 40-bit carry chain
  logic  [HALF_TRAP:0] p1_low;
  trap_t               p2_difference;

  assign p1_low = {1'b0, p1_peak_q[HALF_TRAP-1:0]} - {1'b0, p1_base_q[HALF_TRAP-1:0]};

  always_ff @(posedge clk) begin
    p2_low_q       <= p1_low[HALF_TRAP-1:0];
    p2_borrow_q    <= p1_low[HALF_TRAP];
    p2_peak_high_q <= p1_peak_q[TRAP_WIDTH-1:HALF_TRAP];
    p2_base_high_q <= p1_base_q[TRAP_WIDTH-1:HALF_TRAP];
  end

  // P2: energy shift
  assign p2_difference = {p2_peak_high_q - p2_base_high_q - HALF_TRAP'(p2_borrow_q), p2_low_q};

  always_ff @(posedge clk) begin
    p3_shifted_q <= p2_difference >>> p2_q.energy_shift;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_q <= '0;
      p2_q <= '0;
      p3_q <= '0;
    end else begin
      p1_q <= p0_info;
      p2_q <= p1_q;
      p3_q <= p2_q;
    end
  end

  // P3: clamp, payload and report
  logic [ ENERGY_WIDTH-1:0] p3_energy;
  logic [PAYLOAD_WIDTH-1:0] p3_payload;

  always_comb begin
    if (p3_shifted_q < 0) begin
      p3_energy = '0;
    end else if (p3_shifted_q > ENERGY_MAX) begin
      p3_energy = '1;
    end else begin
      p3_energy = p3_shifted_q[ENERGY_WIDTH-1:0];
    end

    if (p3_q.event_class == CLASS_NORMAL) begin
      p3_payload = {1'b0, p3_energy};
    end else begin
      p3_payload = {compress_energy(p3_energy), duration_field(p3_q.duration)};
    end
  end

  // Constant-fraction time, or the open sample without a crossing
  logic [EVENT_TIME_WIDTH-1:0] p3_time;
  logic [  FRACTION_WIDTH-1:0] p3_fraction;

  assign p3_time     = cfd.found ? cfd.sample_time : p3_q.open_time;
  assign p3_fraction = cfd.found ? cfd.fraction : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report <= '0;
    end else begin
      report                               <= '0;
      report.valid                         <= p3_q.valid;
      report.early                         <= p3_q.early;
      report.event_data.channel            <= {LANE_ID, p3_q.slot};
      report.event_data.event_class        <= p3_q.event_class;
      report.event_data.flags.piled_up     <= p3_q.piled_up;
      report.event_data.flags.no_cfd       <= !cfd.found;
      report.event_data.flags.forced_close <= p3_q.forced_close;
      report.event_data.payload            <= p3_payload;
      report.event_data.stime_lsb          <= p3_time[EVENT_TIME_WIDTH-1:HALF_TIME_WIDTH];
      report.event_data.ptime              <= p3_time[HALF_TIME_WIDTH-1:0];
      report.event_data.fraction           <= p3_fraction;
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{cfg, p0_cfg, p3_q.energy_shift, trig.event_open};

  // Assertions
`ifndef SYNTHESIS
  // Reports of one channel leave in the order of their opens. A channel has one
  // event at most awaiting its report, so the record a report carries must have
  // started after the channel's previous report. We check that order on the
  // strobes rather than on the open times, which wrap and can be moved back.
  logic [NUM_SLOTS-1:0] record_since_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_since_report <= '0;
    end else if (trig.valid && trig.record_start) begin
      record_since_report[trig.slot] <= 1'b1;
    end else if (trig.valid && trig.report) begin
      record_since_report[trig.slot] <= 1'b0;
    end
  end

  a_open_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid && trig.report |-> record_since_report[trig.slot])
  else $error("hdq_pulse: slot %0d reports a record taken before its previous report", trig.slot);

  // The lane's report latency, which the lane's own checks count on
  a_report_latency :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid && trig.report |-> ##PULSE_LATENCY report.valid)
  else $error("hdq_pulse: report strobe without a report %0d cycles later", PULSE_LATENCY);

  a_no_report_without_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(trig.valid && trig.report) |-> ##PULSE_LATENCY !report.valid)
  else $error("hdq_pulse: report with no report strobe %0d cycles earlier", PULSE_LATENCY);

  // The timing in the last stage belongs to the report's own sample
  a_cfd_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_q.valid |-> cfd.valid && cfd.slot == p3_q.slot)
  else $error("hdq_pulse: timing of slot %0d met the report of slot %0d", cfd.slot, p3_q.slot);

  // Time tags never decrease within a channel. The reference is dropped when a
  // channel's sample time does not step by one, which a gap in valid samples or a
  // TIME_SET load does, and tags are compared modulo 2^32 in 1/16 samples.
  localparam int unsigned TagWidth = EVENT_TIME_WIDTH + FRACTION_WIDTH;

  logic [NUM_SLOTS-1:0]                       tag_known;
  logic [NUM_SLOTS-1:0]                       time_seen;
  logic [NUM_SLOTS-1:0][EVENT_TIME_WIDTH-1:0] time_last;
  logic [NUM_SLOTS-1:0][        TagWidth-1:0] tag_last;
  logic [ TagWidth-1:0]                       p3_tag;
  logic [ TagWidth-1:0]                       tag_step;

  assign p3_tag   = {p3_time, p3_fraction};
  assign tag_step = p3_tag - tag_last[p3_q.slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_known <= '0;
      time_seen <= '0;
      time_last <= '0;
      tag_last  <= '0;
    end else begin
      if (trig.valid) begin
        time_seen[trig.slot] <= 1'b1;
        time_last[trig.slot] <= trig.sample_time;
        if (!time_seen[trig.slot] || trig.sample_time != time_last[trig.slot] + 1'b1) begin
          tag_known[trig.slot] <= 1'b0;
        end
      end
      if (p3_q.valid) begin
        tag_known[p3_q.slot] <= 1'b1;
        tag_last[p3_q.slot]  <= p3_tag;
      end
    end
  end

  a_time_never_decreases :
  assert property (@(posedge clk) disable iff (!rst_n)
    p3_q.valid && tag_known[p3_q.slot] |-> !tag_step[TagWidth-1])
  else
    $error(
        "hdq_pulse: slot %0d time tag 0x%0h after 0x%0h", p3_q.slot, p3_tag, tag_last[p3_q.slot]
    );

  // Every report but an early one comes at or after the flat-top sample
  a_peak_before_report :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid && trig.report && !trig.report_early |-> trig.peak || peak_seen_q[trig.slot])
  else $error("hdq_pulse: slot %0d reported before its flat-top sample", trig.slot);
`endif

endmodule
