// Shared steps of the relock tests: a phase slip of all four lanes, and
// stimuli placed on exact edges around the REALIGN

// Return just after edge `target`, with the cycle count settled on the next one.
task automatic wait_past_edge(input longint target);
  if (longint'(cycle) > target + 1) begin
    fail($sformatf("wait_past_edge: edge %0d has already passed", target));
    return;
  end
  while (longint'(cycle) <= target) begin
    @(posedge clk);
    #(ClockPeriod / 4);
    if (cycle % 1024 == 0) kick();
  end
  kick();
endtask

// A register read that completes at edge `done`, which must lie far enough ahead.
task automatic apb_read_done_at(input addr_t addr, input longint unsigned done,
                                output logic [31:0] value);
  if (apb_write_latency == 0) measure_apb_latency();
  @(posedge clk);
  while (cycle + longint'(apb_write_latency) < done) @(posedge clk);
  apb_read(addr, value);
  if (apb_last_cycle != done) begin
    fail($sformatf("read of %s completed at edge %0d, meant for %0d", reg_name(addr),
                   apb_last_cycle, done));
  end
endtask

// Round `index` of the stimulus: all lanes lose adc_valid at edge gap_at_<index>
// for gap_cycles edges and come back with the skews skew_<index>_<lane>. The
// lanes keep their old lock, so every lane that moved shows ALIGN_ERROR.
task automatic phase_slip(input int index);
  longint gap_at;
  logic [31:0] value;
  logic [3:0] moved;

  gap_at = param($sformatf("gap_at_%0d", index));
  wait_past_edge(gap_at - 40);
  for (int lane = 0; lane < NumLanes; lane++) lane_gap(lane, gap_at, param("gap_cycles"));
  wait_past_edge(gap_at + 4);
  moved = '0;
  for (int lane = 0; lane < NumLanes; lane++) begin
    if (u_adc.skew[lane] != int'(param($sformatf("skew_%0d_%0d", index, lane)))) begin
      change_lane_skew(lane, int'(param($sformatf("skew_%0d_%0d", index, lane))));
      moved[lane] = 1'b1;
    end
  end
  if (longint'(cycle) >= gap_at + param("gap_cycles")) begin
    fail($sformatf("round %0d: the skews changed after the gap", index));
  end
  wait_past_edge(gap_at + param("gap_cycles") + 32);
  apb_read(LANE_STATUS, value);
  expect_count($sformatf("round %0d: LANE_STATUS after the slip", index), value[7:0],
               {moved, 4'hf});
endtask

// After a relock: every lane locked and no alignment error.
task automatic expect_relocked(input int index);
  logic [31:0] value;
  wait_status(StatusLocked, 1'b1, 2_000);
  apb_read(LANE_STATUS, value);
  expect_count($sformatf("round %0d: LANE_STATUS after REALIGN", index), value[7:0], 8'h0f);
endtask

// Read TIME_NOW_LO so that it returns the count of edge `at` (three cycles
// before the first access cycle), then TIME_NOW_HI. The model checks both.
task automatic time_now_of_edge(input longint at);
  logic [31:0] low;
  logic [31:0] high;
  apb_read_done_at(TIME_NOW_LO, longint'(at + 4), low);
  apb_read(TIME_NOW_HI, high);
endtask
