// Constant-fraction timing for the four channels of a lane.
// Each sample forms b(n) = 8 G(n - D) - F G(n) from the shaper's moving sum and a
// short per-channel history, and the channel's arming state finds the zero
// crossings as the samples pass. A restoring divider shared by the lane
// interpolates every crossing, and the event stage, in step with the pulse stage's
// last cycle, keeps each channel's latest crossing and its event's crossing and
// hands the event's time to the report.
module hdq_cfd
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    input  hdq_cfg_t    cfg,
    input  hdq_shaped_t shaped,
    input  hdq_trig_t   trig,
    output hdq_cfd_t    cfd
);

  localparam int unsigned HistoryDepth = 2 ** CFD_DELAY_WIDTH - 1;
  localparam int unsigned EighthsShift = CFD_FRACTION_WIDTH;
  localparam int unsigned ScaledWidth = FAST_SUM_WIDTH + EighthsShift;
  localparam int unsigned BipolarWidth = ScaledWidth + 1;
  // -b(n0 - 1) and b(n0) - b(n0 - 1) both fit unsigned in the width of b
  localparam int unsigned DivideWidth = BipolarWidth;
  localparam int unsigned ArmFloorWidth = CFD_ARM_WIDTH + 1;
  // Samples since the last saturated one, saturating above the widest span D + 2^S
  localparam int unsigned MaxSatSpan = (2 ** CFD_DELAY_WIDTH - 1) + 2 ** (2 ** FAST_SHIFT_WIDTH - 1);
  localparam int unsigned SatAgeWidth = $clog2(MaxSatSpan + 2);
  localparam int unsigned SatReachWidth = SatAgeWidth;
  localparam int unsigned AgeWidth = CFD_WINDOW_WIDTH + 1;
  // The event stage meets the pulse stage's last step
  localparam int unsigned MarkDelay = PULSE_LATENCY - 1;

  typedef logic signed [FAST_SUM_WIDTH-1:0] sum_t;
  typedef logic signed [BipolarWidth-1:0] bipolar_t;
  typedef logic [SatAgeWidth-1:0] sat_age_t;
  typedef logic [AgeWidth-1:0] age_t;
  typedef logic [EVENT_TIME_WIDTH-1:0] event_time_t;
  typedef logic [FRACTION_WIDTH-1:0] fraction_t;

  localparam sat_age_t SAT_AGE_NONE = '1;
  localparam age_t AGE_NONE = '1;

  // C1 to C2
  typedef struct packed {
    logic                          valid;
    logic [SLOT_WIDTH-1:0]         slot;
    logic                          restart;
    logic                          saturated;
    sum_t                          delayed;
    sum_t                          current;
    logic [CFD_FRACTION_WIDTH-1:0] fraction;
    logic [CFD_ARM_WIDTH-1:0]      arm;
    logic [SatReachWidth-1:0]      sat_reach;
    logic [CFD_WINDOW_WIDTH-1:0]   window;
  } c1_t;

  // C2 to C3
  typedef struct packed {
    logic                            valid;
    logic [SLOT_WIDTH-1:0]           slot;
    logic                            restart;
    logic                            saturated;
    bipolar_t                        bipolar;
    bipolar_t                        previous;
    logic signed [ArmFloorWidth-1:0] arm_floor;
    logic [SatReachWidth-1:0]        sat_reach;
    logic [CFD_WINDOW_WIDTH-1:0]     window;
  } c2_t;

  // C3 through the divider to the event stage
  typedef struct packed {
    logic                        valid;
    logic [SLOT_WIDTH-1:0]       slot;
    logic                        restart;
    logic                        crossing;
    logic [CFD_WINDOW_WIDTH-1:0] window;
  } cross_tag_t;

  // Trigger marks of the same sample, delayed to the event stage
  typedef struct packed {
    logic                  valid;
    logic [SLOT_WIDTH-1:0] slot;
    logic                  record_start;
    logic                  event_open;
    logic                  report;
    logic                  report_early;
    event_time_t           crossing_time;
  } marks_t;

  // Event stage state of a channel
  typedef enum logic [1:0] {
    SEARCH_IDLE,
    SEARCH_RISE,
    SEARCH_AFTER
  } search_e;

  typedef struct packed {
    logic        latest_valid;
    event_time_t latest_time;
    fraction_t   latest_fraction;
    age_t        latest_age;
    search_e     search;
    age_t        open_age;
    logic        found;
    event_time_t found_time;
    fraction_t   found_fraction;
  } event_state_t;

  localparam event_state_t EVENT_RESET = '{
      latest_valid: 1'b0,
      latest_time: '0,
      latest_fraction: '0,
      latest_age: AGE_NONE,
      search: SEARCH_IDLE,
      open_age: AGE_NONE,
      found: 1'b0,
      found_time: '0,
      found_fraction: '0
  };

  function automatic age_t age_step(input age_t age);
    return (age == AGE_NONE) ? age : age + age_t'(1);
  endfunction

  // Input register
  hdq_shaped_t in_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
    end else begin
      in_q <= shaped;
    end
  end

  // C1: settings and G(n - D)
  //
  // The settings are read in the cycle in which the trigger reads its own for the
  // same sample, so a set applied at sample n acts from n + 1 here as well. The
  // history holds G(n - 1) to G(n - 15) of each channel, and a restart empties it.
  hdq_ch_cfg_t channel_cfg;
  sum_t        history     [NUM_SLOTS][HistoryDepth];
  sum_t        delayed;
  c1_t         c1_d;
  c1_t         c1_q;

  assign channel_cfg = cfg.ch[LANE*NUM_SLOTS+32'(in_q.slot)];

  always_comb begin
    delayed = '0;
    for (int depth = 0; depth < HistoryDepth; depth++) begin
      if (channel_cfg.cfd_delay == CFD_DELAY_WIDTH'(depth + 1)) begin
        delayed = history[in_q.slot][depth];
      end
    end
    if (in_q.restart) begin
      delayed = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (in_q.valid) begin
      history[in_q.slot][0] <= in_q.fast_sum;
      for (int depth = 1; depth < HistoryDepth; depth++) begin
        history[in_q.slot][depth] <= in_q.restart ? '0 : history[in_q.slot][depth-1];
      end
    end
  end

  always_comb begin
    c1_d = '0;
    c1_d.valid = in_q.valid;
    c1_d.slot = in_q.slot;
    c1_d.restart = in_q.restart;
    c1_d.saturated = in_q.saturated;
    c1_d.delayed = delayed;
    c1_d.current = in_q.fast_sum;
    c1_d.fraction = channel_cfg.cfd_fraction;
    c1_d.arm = channel_cfg.cfd_arm;
    c1_d.sat_reach = SatReachWidth'(channel_cfg.cfd_delay) + (SatReachWidth'(1) << in_q.fast_shift);
    c1_d.window = channel_cfg.cfd_window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c1_q <= '0;
    end else begin
      c1_q <= c1_d;
    end
  end

  // C2: b(n), the arming level -CFD_ARM, and the channel's previous b
  //
  // F * G is the sum of G, 2G and 4G as the bits of F select them, so b is one
  // four-operand sum, which synthesis builds as a carry-save tree and one adder.
  // The previous b is read here, a stage ahead of its use, to keep the slot
  // decode out of C3's subtraction. Valid samples of a slot are four cycles
  // apart, so C3 has written it by now.
  c2_t      c2_d;
  c2_t      c2_q;
  bipolar_t scaled_sum[CFD_FRACTION_WIDTH];
  bipolar_t previous_q[         NUM_SLOTS];

  always_comb begin
    for (int bit_index = 0; bit_index < CFD_FRACTION_WIDTH; bit_index++) begin
      scaled_sum[bit_index] = c1_q.fraction[bit_index]
          ? BipolarWidth'(c1_q.current) <<< bit_index : '0;
    end
  end

  always_comb begin
    c2_d = '0;
    c2_d.valid = c1_q.valid;
    c2_d.slot = c1_q.slot;
    c2_d.restart = c1_q.restart;
    c2_d.saturated = c1_q.saturated;
    c2_d.bipolar   = (BipolarWidth'(c1_q.delayed) <<< EighthsShift) - scaled_sum[0]
                   - scaled_sum[1] - scaled_sum[2];
    c2_d.arm_floor = -$signed({1'b0, c1_q.arm});
    c2_d.previous = previous_q[c1_q.slot];
    c2_d.sat_reach = c1_q.sat_reach;
    c2_d.window = c1_q.window;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c2_q <= '0;
    end else begin
      c2_q <= c2_d;
    end
  end

  // C3: arming, crossings and the divider's operands
  //
  // Each channel keeps its arming bit and the samples since its last saturated
  // sample, read and written back in this one stage, and writes its previous b.
  logic                         armed_q         [NUM_SLOTS];
  sat_age_t                     sat_age_q       [NUM_SLOTS];

  logic                         c3_armed_before;
  logic                         c3_positive;
  logic                         c3_low;
  logic                         c3_crossing;
  logic                         c3_armed_next;
  sat_age_t                     c3_sat_age;
  logic                         c3_clean;
  bipolar_t                     c3_previous;

  cross_tag_t                   divide_tag_d;
  logic       [DivideWidth-1:0] numerator_q;
  logic       [DivideWidth-1:0] denominator_q;
  cross_tag_t                   divide_tag_q;

  assign c3_previous = c2_q.previous;
  assign c3_armed_before = armed_q[c2_q.slot] && !c2_q.restart;
  assign c3_positive = !c2_q.bipolar[BipolarWidth-1] && (c2_q.bipolar != '0);
  assign c3_low = c2_q.bipolar <= BipolarWidth'(c2_q.arm_floor);
  assign c3_crossing = c2_q.valid && c3_armed_before && c3_positive;
  assign c3_armed_next = c2_q.valid && (c3_low || (c3_armed_before && !c3_positive));

  // A crossing with a saturated sample from n0 - D - 2^S to n0 still disarms but
  // times nothing. Invalid samples count too, since the span is in sample indices.
  assign c3_sat_age = (c2_q.valid && c2_q.saturated) ? '0
      : (sat_age_q[c2_q.slot] == SAT_AGE_NONE) ? SAT_AGE_NONE : sat_age_q[c2_q.slot] + 1'b1;
  assign c3_clean = c3_sat_age > SatAgeWidth'(c2_q.sat_reach);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        armed_q[slot]    <= 1'b0;
        previous_q[slot] <= '0;
        sat_age_q[slot]  <= SAT_AGE_NONE;
      end
    end else begin
      sat_age_q[c2_q.slot] <= c3_sat_age;
      if (c2_q.valid) begin
        armed_q[c2_q.slot]    <= c3_armed_next;
        previous_q[c2_q.slot] <= c2_q.bipolar;
      end
    end
  end

  always_comb begin
    divide_tag_d          = '0;
    divide_tag_d.valid    = c2_q.valid;
    divide_tag_d.slot     = c2_q.slot;
    divide_tag_d.restart  = c2_q.restart;
    divide_tag_d.crossing = c3_crossing && c3_clean;
    divide_tag_d.window   = c2_q.window;
  end

  // b(n0 - 1) is 0 or negative and b(n0) positive at a crossing
  always_ff @(posedge clk) begin
    numerator_q   <= DivideWidth'(-c3_previous);
    denominator_q <= DivideWidth'(c2_q.bipolar - c3_previous);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      divide_tag_q <= '0;
    end else begin
      divide_tag_q <= divide_tag_d;
    end
  end

  // D1 to D4: r = floor(16 * -b(n0 - 1) / (b(n0) - b(n0 - 1)))
  cross_tag_t crossed;
  fraction_t  interpolated;

  hdq_cfd_divide #(
      .WIDTH(DivideWidth),
      .STEPS(FRACTION_WIDTH),
      .tag_t(cross_tag_t)
  ) u_divide (
      .clk        (clk),
      .rst_n      (rst_n),
      .in_tag     (divide_tag_q),
      .numerator  (numerator_q),
      .denominator(denominator_q),
      .out_tag    (crossed),
      .quotient   (interpolated)
  );

  // Trigger marks, from the trigger's output register to the event stage. The
  // crossing time n0 - 1 is formed on the way.
  marks_t marks_q[MarkDelay];
  marks_t marks;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < MarkDelay; stage++) begin
        marks_q[stage] <= '0;
      end
    end else begin
      marks_q[0] <= '{
          valid: trig.valid,
          slot: trig.slot,
          record_start: trig.record_start,
          event_open: trig.event_open,
          report: trig.report,
          report_early: trig.report_early,
          crossing_time: trig.sample_time - event_time_t'(1)
      };
      for (int stage = 1; stage < MarkDelay; stage++) begin
        marks_q[stage] <= marks_q[stage-1];
      end
    end
  end

  assign marks = marks_q[MarkDelay-1];

  // E: event crossing
  //
  // An event takes the latest crossing from W samples before its open up to its
  // qualification, or else the first one after the qualification up to o + W. The
  // latest crossing is forgotten at every report and restart, so a crossing at or
  // before the previous report point or before a restart is never taken. A restart
  // up to the qualification also drops the crossing the event has found so far, and
  // one after it changes nothing for the event.
  event_state_t event_q    [NUM_SLOTS];
  event_state_t event_now;
  event_state_t event_next;
  age_t         window;
  logic         in_window;
  hdq_cfd_t     result;

  assign event_now = event_q[marks.slot];
  assign window = age_t'(crossed.window);

  always_comb begin
    event_next            = event_now;
    event_next.latest_age = age_step(event_now.latest_age);
    event_next.open_age   = age_step(event_now.open_age);

    if (crossed.restart) begin
      event_next.latest_valid = 1'b0;
      if (event_now.search == SEARCH_RISE) begin
        event_next.found = 1'b0;
      end
    end

    // Open sample
    if (marks.record_start) begin
      event_next.search         = SEARCH_RISE;
      event_next.open_age       = '0;
      event_next.found          = event_next.latest_valid && event_next.latest_age <= window;
      event_next.found_time     = event_now.latest_time;
      event_next.found_fraction = event_now.latest_fraction;
    end

    // This sample's crossing
    in_window = event_next.open_age <= window;
    if (crossed.crossing) begin
      if (in_window && (event_next.search == SEARCH_RISE
          || (event_next.search == SEARCH_AFTER && !event_next.found))) begin
        event_next.found          = 1'b1;
        event_next.found_time     = marks.crossing_time;
        event_next.found_fraction = interpolated;
      end
      event_next.latest_valid    = 1'b1;
      event_next.latest_time     = marks.crossing_time;
      event_next.latest_fraction = interpolated;
      event_next.latest_age      = '0;
    end

    if (marks.event_open) begin
      event_next.search = SEARCH_AFTER;
    end

    // An early report by a forced apply has its report point one sample back, so it
    // takes the state before this sample
    result       = '0;
    result.valid = marks.valid;
    result.slot  = marks.slot;
    if (marks.report) begin
      if (marks.report_early) begin
        result.found       = event_now.found;
        result.sample_time = event_now.found_time;
        result.fraction    = event_now.found_fraction;
      end else begin
        result.found       = event_next.found;
        result.sample_time = event_next.found_time;
        result.fraction    = event_next.found_fraction;
      end
      event_next.search       = SEARCH_IDLE;
      event_next.found        = 1'b0;
      event_next.latest_valid = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        event_q[slot] <= EVENT_RESET;
      end
    end else if (marks.valid) begin
      event_q[marks.slot] <= event_next;
    end
  end

  assign cfd = result;

  // Settings of other lanes
  logic unused_inputs;
  assign unused_inputs = ^{cfg, channel_cfg, in_q.index, in_q.fast, in_q.trap, in_q.settled, in_q.acq, trig};

  // Assertions
`ifndef SYNTHESIS
  // The crossing path and the trigger's marks carry the same sample
  a_marks_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
    marks.valid == crossed.valid && (!marks.valid || marks.slot == crossed.slot))
  else
    $error(
        "hdq_cfd: trigger marks of slot %0d meet crossing of slot %0d", marks.slot, crossed.slot
    );

  // A crossing needs b(n0 - 1) <= 0 < b(n0), so the interpolation is in range
  a_operands_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
    divide_tag_q.crossing |-> numerator_q < denominator_q)
  else $error("hdq_cfd: numerator %0d not below denominator %0d", numerator_q, denominator_q);

  a_report_after_open :
  assert property (@(posedge clk) disable iff (!rst_n)
    marks.valid && marks.report |-> event_now.search == SEARCH_AFTER)
  else $error("hdq_cfd: slot %0d reported with no event search", marks.slot);

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {marks.valid, crossed.valid, crossed.crossing}
  ))
  else $error("hdq_cfd: unknown valid or crossing");
`endif

endmodule
