// Frame lock of the four lanes onto one common sample period.
// After reset or REALIGN we wait until every lane is valid, note the cycle phase of
// each lane's first marker and, if the phases fit in two neighbouring values, delay the
// early lanes by one cycle so that the latest marker defines slot 0. The lanes are
// declared locked at the next slot 0, and later markers are checked against the lock.
// The common phase stays on the old grid until the first period of the new grid starts.
module hdq_frame_align
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_LANES-1:0] adc_valid,
    input logic [NUM_LANES-1:0] frame_seen,
    input logic                 realign,

    output logic [ NUM_LANES-1:0][SLOT_WIDTH-1:0] lane_delay,
    output logic [ NUM_LANES-1:0]                 lane_locked,
    output logic [ NUM_LANES-1:0]                 align_error,
    output logic                                  frame_locked,
    output logic [SLOT_WIDTH-1:0]                 frame_phase,
    output logic                                  frame_end
);

  typedef enum logic [1:0] {
    LOCK_WAIT_VALID,
    LOCK_COLLECT,
    LOCK_ARMED,
    LOCK_DONE
  } lock_state_e;

  typedef logic [SLOT_WIDTH-1:0] phase_t;

  // frame_seen arrives one cycle after the port, and slot 0 of the latest lane leaves
  // the input stage two cycles after its frame_seen.
  localparam phase_t SeenToOutput = phase_t'(2);

  lock_state_e                 state;
  phase_t                      cycle_phase;
  logic        [NUM_LANES-1:0] valid_q;
  logic        [NUM_LANES-1:0] seen;
  phase_t      [NUM_LANES-1:0] marker_phase;
  phase_t                      latest_phase;

  // First markers of this attempt
  logic                        collecting;
  logic        [NUM_LANES-1:0] seen_next;
  phase_t      [NUM_LANES-1:0] marker_phase_next;

  always_comb begin
    collecting = (state == LOCK_COLLECT) || (state == LOCK_WAIT_VALID && &valid_q);
    seen_next = seen;
    marker_phase_next = marker_phase;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (collecting && frame_seen[lane] && !seen[lane]) begin
        seen_next[lane] = 1'b1;
        marker_phase_next[lane] = cycle_phase;
      end
    end
  end

  // Lock rule on the recorded phases
  logic                   all_seen;
  logic                   phases_fit;
  logic                   late_present;
  phase_t                 early_phase;
  phase_t                 decided_latest;
  phase_t [NUM_LANES-1:0] decided_delay;

  always_comb begin
    all_seen = collecting && &seen_next;
    phases_fit = 1'b0;
    early_phase = '0;

    // A lane is the earliest when every lane sits at its phase or one after it
    for (int lane = NUM_LANES - 1; lane >= 0; lane--) begin
      logic fits;
      fits = 1'b1;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (marker_phase_next[other] != marker_phase_next[lane] &&
            marker_phase_next[other] != marker_phase_next[lane] + 1'b1) begin
          fits = 1'b0;
        end
      end
      if (fits) begin
        phases_fit  = 1'b1;
        early_phase = marker_phase_next[lane];
      end
    end

    late_present = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (marker_phase_next[lane] == early_phase + 1'b1) begin
        late_present = 1'b1;
      end
    end

    decided_latest = late_present ? early_phase + 1'b1 : early_phase;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      decided_delay[lane] = phase_t'(late_present && marker_phase_next[lane] == early_phase);
    end
  end

  logic lock_decided;
  logic lock_failed;
  logic lock_taken;

  assign lock_decided = !realign && all_seen && phases_fit;
  assign lock_failed  = !realign && all_seen && !phases_fit;

  // Slot 0 of the first sample after the decision is at the input stage's last register
  assign lock_taken   = !realign && state == LOCK_ARMED && cycle_phase == latest_phase;

  // Lock state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= LOCK_WAIT_VALID;
      cycle_phase  <= '0;
      valid_q      <= '0;
      seen         <= '0;
      marker_phase <= '0;
      latest_phase <= '0;
      lane_delay   <= '0;
      lane_locked  <= '0;
      align_error  <= '0;
      frame_locked <= 1'b0;
    end else begin
      cycle_phase <= cycle_phase + 1'b1;
      valid_q     <= adc_valid;

      if (realign) begin
        state       <= LOCK_WAIT_VALID;
        seen        <= '0;
        lane_locked <= '0;
        align_error <= '0;
      end else begin
        case (state)
          LOCK_WAIT_VALID, LOCK_COLLECT: begin
            seen         <= seen_next;
            marker_phase <= marker_phase_next;
            if (collecting) begin
              state <= LOCK_COLLECT;
            end
            if (lock_decided) begin
              state        <= LOCK_ARMED;
              latest_phase <= decided_latest;
              lane_delay   <= decided_delay;
            end else if (lock_failed) begin
              seen        <= '0;
              align_error <= '1;
            end
          end

          LOCK_ARMED, LOCK_DONE: begin
            for (int lane = 0; lane < NUM_LANES; lane++) begin
              if (frame_seen[lane] && cycle_phase != marker_phase[lane]) begin
                align_error[lane] <= 1'b1;
              end
            end
            if (lock_taken) begin
              state        <= LOCK_DONE;
              lane_locked  <= '1;
              frame_locked <= 1'b1;
            end
          end

          // The four states fill the 2-bit code, so no value reaches this arm
          /* verilator coverage_off */
          default: state <= LOCK_WAIT_VALID;
          /* verilator coverage_on */
        endcase
      end
    end
  end

  // Common phase at the input stage's output
  //
  // The grid in use takes the new latest phase only when slot 0 of the new grid's first
  // period reaches the input stage's last register, so every period of the old grid keeps
  // its boundaries and the last one lasts one to four cycles. The phase is worked out one
  // cycle ahead, so frame_end marks the last cycle of every period, a cut one included.
  phase_t grid_phase;
  phase_t grid_phase_next;
  phase_t phase_ahead;

  assign grid_phase_next = lock_taken ? latest_phase : grid_phase;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grid_phase  <= '0;
      phase_ahead <= -phase_t'(1);
      frame_phase <= -SeenToOutput;
      frame_end   <= 1'b0;
    end else begin
      grid_phase  <= grid_phase_next;
      phase_ahead <= cycle_phase - grid_phase_next;
      frame_phase <= phase_ahead;
      frame_end   <= cycle_phase == grid_phase_next;
    end
  end

  // Assertions
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert_lane
    assert property (@(posedge clk) disable iff (!rst_n) lane_delay[lane] <= phase_t'(1))
    else $error("lane %0d delay above one cycle", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n) lane_locked == '0 || lane_locked == '1)
  else $error("lanes locked apart");

  assert property (@(posedge clk) disable iff (!rst_n) frame_locked |=> frame_locked)
  else $error("frame lock dropped without reset");

  assert property (@(posedge clk) disable iff (!rst_n) lane_locked[0] |-> frame_locked)
  else $error("a lane is locked but the frame is not");

  assert property (@(posedge clk) disable iff (!rst_n) frame_end == (phase_ahead == '0))
  else $error("period end away from the next phase 0");

  assert property (@(posedge clk) disable iff (!rst_n) !frame_end && $past(
      rst_n
  ) |=> frame_phase == $past(
      frame_phase
  ) + 1'b1)
  else $error("frame phase skipped inside a sample period");

  assert property (@(posedge clk) disable iff (!rst_n) frame_end |=> frame_phase == '0)
  else $error("sample period started away from phase 0");

  assert property (@(posedge clk) disable iff (!rst_n) grid_phase != $past(
      grid_phase
  ) |-> frame_end)
  else $error("grid moved inside a sample period");

  assert property (@(posedge clk) disable iff (!rst_n) $rose(lane_locked[0]) |-> frame_end)
  else $error("lanes locked away from the end of a sample period");

endmodule
