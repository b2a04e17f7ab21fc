// Continuous snapshots of four channels at 200 kcps on every channel, one open
// in seven kept, beside events and spectra, with the sink ready in three
// cycles of four. The first integration (1 to 2 ms) is read out through the
// shared read stage while records go out.

task automatic test_snap_continuous_flare();
  localparam logic [15:0] SpectrumMask = 16'h8421;
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] value;
  int captures[NumCaptures];
  spectrum_t spectra_seen[$];
  waveform_t waves[$];

  captures = '{0, 5, 10, 15};
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(LINK_BUDGET, 4500);
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapContinuous, TapBaselineSub, 16'hFFFF, int'(param("prescale")), 64, 256);
  commit_and_wait();
  spectra_enable(1, SpectrumMask);
  snap_arm();
  start_acquisition();
  sink_random(75);

  // a group read of one channel every 100 us
  while (longint'(cycle) + 45_000 < 4 * param("traffic_end")) begin
    wait_cycles(45_000);
    read_group(int'((cycle / 45_000) % NumChannels), flux, lost, sent, resident);
  end
  wait_sample(param("traffic_end"));
  stop_acquisition();

  // Snapshots stop with the next arming, which takes MODE OFF. The second
  // integration is left open, and only the first is read out.
  apb_write(SNAP_CTRL, snap_ctrl(SnapOff, TapBaselineSub, 1'b0));
  apb_write(COMMIT, 1);
  snap_abort();
  wait_snap_quiet(20_000);
  wait_spectra(4, 40_000);
  wait_stream_idle(256, 100_000);
  wait_status(StatusStopped, 1'b1, 4 * 8_000 + 100_000);

  waveforms_of(waves);
  if (records_seen() < 20) fail($sformatf("only %0d records in the flare", records_seen()));
  foreach (waves[index]) begin
    expect_count($sformatf("tap of waveform packet %0d", index), waves[index].tap, TapBaselineSub);
    expect_count($sformatf("capture channel of waveform packet %0d", index),
                 captures[waves[index].capture], waves[index].channel);
  end
  spectra_of(-1, spectra_seen);
  expect_count("spectrum packets", spectra_seen.size(), 4);
  apb_read(SNAP_MISSED, value);
  if (value == 0) fail("no candidate missed at 200 kcps");
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    expect_count($sformatf("LOST(%0d)", channel), lost, 0);
  end
endtask
