// Poisson pulses at 200 kcps on every channel; the live-time and loss targets
// are checked against the model after the run

task automatic test_flare_200k();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] live;
  longint traffic_end;

  traffic_end = param("traffic_end");
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(NORMAL_DEADTIME, 450);
  apb_write(LINK_BUDGET, 4500);
  commit_and_wait();
  start_acquisition();

  // a group read of one channel every 100 us
  while (longint'(cycle) + 45_000 < 4 * traffic_end) begin
    wait_cycles(45_000);
    read_group(int'((cycle / 45_000) % NumChannels), flux, lost, sent, resident);
  end
  wait_sample(param("end") - 100);
  stop_acquisition();
  wait_stream_idle(256, 100_000);

  // Nothing may be lost with the link unlimited, and at least a third of the
  // offered pulses must be events (dead time takes about 45 %). LIVE goes to
  // the model.
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    expect_count($sformatf("LOST(%0d)", channel), lost, 0);
    if (longint'(flux) < (traffic_end - FirstTrafficSample) * 200_000 / 112_500_000 / 3) begin
      fail($sformatf("FLUX(%0d) only %0d in a 200 kcps flare", channel, flux));
    end
    apb_read(LIVE(channel), live);
  end
endtask
