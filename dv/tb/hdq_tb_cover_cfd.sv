// Cover points of the constant-fraction timing, bound into every hdq_cfd.
// We follow each channel's event from its rise to its report and name the reason
// when the report carries no crossing. The arming stage runs five cycles ahead of
// the event stage, so its observations are delayed to meet the trigger's marks.
module hdq_tb_cover_cfd
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arming stage
    input logic                  arm_valid,
    input logic [SLOT_WIDTH-1:0] arm_slot,
    input logic                  arm_restart,
    input logic                  arm_was_armed,
    input logic                  arm_armed_next,
    input logic                  arm_crossing,
    input logic                  arm_clean,

    // Event stage
    input logic                        event_valid,
    input logic [      SLOT_WIDTH-1:0] event_slot,
    input logic [CFD_WINDOW_WIDTH-1:0] event_window,
    input logic                        record_start,
    input logic                        report,
    input logic                        report_early,
    input logic                        found
);

  // Divider input register and its four steps
  localparam int unsigned ArmToEvent = 5;
  localparam int unsigned AgeWidth = CFD_WINDOW_WIDTH + 1;

  typedef logic [AgeWidth-1:0] age_t;

  typedef struct packed {
    logic                  valid;
    logic [SLOT_WIDTH-1:0] slot;
    logic                  cut;
    logic                  armed;
    logic                  dirty_crossing;
  } arm_obs_t;

  typedef struct packed {
    logic in_event;
    logic armed_seen;
    logic dirty_seen;
    logic cut_seen;
    age_t arm_age;
  } track_t;

  localparam age_t AGE_NONE = '1;

  // Arming stage, delayed to the event stage
  arm_obs_t arm_line[ArmToEvent];
  arm_obs_t arm_obs;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ArmToEvent; stage++) begin
        arm_line[stage] <= '0;
      end
    end else begin
      arm_line[0] <= '{
          valid: arm_valid,
          slot: arm_slot,
          cut: arm_valid && arm_restart && arm_was_armed,
          armed: arm_valid && arm_armed_next,
          dirty_crossing: arm_crossing && !arm_clean
      };
      for (int stage = 1; stage < ArmToEvent; stage++) begin
        arm_line[stage] <= arm_line[stage-1];
      end
    end
  end

  assign arm_obs = arm_line[ArmToEvent-1];

  // Event of each channel
  track_t track_q[NUM_SLOTS];
  track_t track_now;
  track_t track_next;

  assign track_now = track_q[event_slot];

  always_comb begin
    track_next = track_now;

    // Open sample, with an arming up to W samples before it
    if (record_start) begin
      track_next = '{
          in_event: 1'b1,
          armed_seen: track_now.arm_age < age_t'(event_window),
          dirty_seen: 1'b0,
          cut_seen: 1'b0,
          arm_age: track_now.arm_age
      };
    end

    if (track_next.in_event) begin
      track_next.armed_seen |= arm_obs.armed;
      track_next.dirty_seen |= arm_obs.dirty_crossing;
      track_next.cut_seen |= arm_obs.cut;
    end

    if (arm_obs.armed) begin
      track_next.arm_age = '0;
    end else if (arm_obs.cut || track_next.arm_age == AGE_NONE) begin
      track_next.arm_age = AGE_NONE;
    end else begin
      track_next.arm_age = track_next.arm_age + 1'b1;
    end

    if (report) begin
      track_next.in_event = 1'b0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        track_q[slot] <= '{arm_age: AGE_NONE, default: '0};
      end
    end else if (event_valid) begin
      track_q[event_slot] <= track_next;
    end
  end

  // Reasons for a report without a crossing
  logic reported;
  logic no_crossing;

  assign reported    = event_valid && report;
  assign no_crossing = reported && !found && !report_early;

  // The two stages must carry the same sample
  a_stages_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      arm_obs.valid == event_valid && (!event_valid || arm_obs.slot == event_slot))
  else $error("hdq_tb_cover_cfd: arming of slot %0d met event slot %0d", arm_obs.slot, event_slot);

  c_cfd_too_small_to_arm :
  cover property (@(posedge clk) disable iff (!rst_n) no_crossing && !track_next.armed_seen);

  // Armed in time, with its crossing later than o + W or never
  c_cfd_crossing_after_window :
  cover property (@(posedge clk) disable iff (!rst_n)
      no_crossing && track_next.armed_seen && !track_next.dirty_seen && !track_next.cut_seen);

  c_cfd_saturated_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) no_crossing && track_next.dirty_seen);

  c_cfd_restart_after_arming :
  cover property (@(posedge clk) disable iff (!rst_n) no_crossing && track_next.cut_seen);

  c_cfd_early_report_before_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) reported && report_early && !found);

  c_cfd_early_report_with_crossing :
  cover property (@(posedge clk) disable iff (!rst_n) reported && report_early && found);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_cfd hdq_tb_cover_cfd u_cover_cfd (
    .clk           (clk),
    .rst_n         (rst_n),
    .arm_valid     (c2_q.valid),
    .arm_slot      (c2_q.slot),
    .arm_restart   (c2_q.restart),
    .arm_was_armed (armed_q[c2_q.slot]),
    .arm_armed_next(c3_armed_next),
    .arm_crossing  (c3_crossing),
    .arm_clean     (c3_clean),
    .event_valid   (marks.valid),
    .event_slot    (marks.slot),
    .event_window  (crossed.window),
    .record_start  (marks.record_start),
    .report        (marks.report),
    .report_early  (marks.report_early),
    .found         (result.found)
);
`endif
