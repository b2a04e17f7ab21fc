// Link budget at a quarter of the offered rate, one channel at ten times the
// others, and a PPS every millisecond. The per-window shares are checked
// after the run from the group reads at each window edge. With spectra on,
// they may be disabled during the traffic (spec_stop), so that the last
// readout falls inside the windows. With wave_budget given, continuous
// snapshots of four channels run on their own budget beside the events.

localparam longint CyclesPerCredit = 4500;

task automatic test_fairness_quarter();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] counts;
  longint window;
  longint traffic_end;
  longint next_edge;
  int pps_sent;
  int pps[$];
  bit spectra_on;
  bit snapshots_on;

  window = param("window");
  traffic_end = param("traffic_end");
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(LINK_BUDGET, 32'(param("link_budget")));
  apb_write(BUDGET_BURST, 64);
  if (params.exists("spec_period")) apb_write(SPEC_BUDGET, 32'(param("spec_budget")));
  snapshots_on = params.exists("wave_budget");
  if (snapshots_on) begin
    for (int capture = 0; capture < NumCaptures; capture++) begin
      snap_capture_set(capture, 3 * capture + 3, 1'b1);
    end
    snap_configure(SnapContinuous, TapRaw, 16'hFFFF, 1, int'(param("snap_pre")),
                   int'(param("snap_length")));
    apb_write(WAVE_BUDGET, 32'(param("wave_budget")));
  end
  commit_and_wait();
  if (snapshots_on) snap_arm();
  spectra_on = params.exists("spec_period");
  if (spectra_on) spectra_enable(int'(param("spec_period")), 16'hFFFF);
  start_acquisition();
  sink_random(90);

  pps_sent  = 0;
  next_edge = param("first_edge");
  while (next_edge < traffic_end) begin
    if (spectra_on && params.exists("spec_stop") && param("spec_stop") < next_edge) begin
      wait_sample(param("spec_stop"));
      spectra_disable();
      spectra_on = 1'b0;
    end
    wait_sample(next_edge);
    read_all_groups();
    fork
      pps_pulse(8);
    join_none
    pps_sent++;
    next_edge += window;
  end
  wait_sample(traffic_end);
  stop_acquisition();
  if (snapshots_on) begin
    apb_write(SNAP_CTRL, snap_ctrl(SnapOff, TapRaw, 1'b0));
    apb_write(COMMIT, 1);
    snap_abort();
  end

  // Drain with the budget lifted, then nothing may be left. The new budget
  // acts at the next packet boundary, which can be a credit away at the old
  // rate, so the quiet window is longer than one credit at any budget.
  apb_write(LINK_BUDGET, 4500);
  apb_write(COMMIT, 1);
  sink_always_ready();
  wait_stream_idle(3 * CyclesPerCredit, 2_000_000);
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    expect_count($sformatf("RESIDENT(%0d) after the drain", channel), resident, 0);
  end
  apb_read(ERROR_COUNTS, counts);
  expect_count("time packets dropped", counts[23:16], 0);
  packets_of_type(PACKET_PPS, pps);
  expect_count("PPS packets on the stream", pps.size(), pps_sent);

  if (snapshots_on) begin
    wait_snap_quiet(100_000);
    if (records_seen() < 4) fail($sformatf("only %0d snapshot records in the run", records_seen()));
  end

  // With spectra on, every integration went out on its own budget in time.
  if (params.exists("spec_period")) begin
    if (spectra_on) spectra_disable();
    wait_spectra_stopped(4 * (param("spec_period") + 1) * SamplesPerMs);
    expect_spectra_complete(int'(param("spec_integrations")));
  end
endtask
