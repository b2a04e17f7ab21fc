// Poisson pulses at 200 kcps on every channel; the live-time and loss targets
// are checked against the model after the run

task automatic test_flare_200k();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] live;
  longint traffic_end;
  longint first_sample;
  longint unsigned flux_at_end[NumChannels];
  longint unsigned totals[NumChannels];
  spectrum_t all[$];

  traffic_end = param("traffic_end");
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(NORMAL_DEADTIME, 450);
  apb_write(LINK_BUDGET, 4500);
  commit_and_wait();

  // With spectra on, acquisition starts once the first integration is open,
  // so the spectra must hold every report.
  if (params.exists("spec_period")) begin
    spectra_enable(int'(param("spec_period")), 16'hFFFF);
    wait_status(StatusSpecActive, 1'b1, 4 * SamplesPerMs + 20_000);
  end
  first_sample = longint'(cycle / 4) > FirstTrafficSample ? longint'(cycle / 4) : FirstTrafficSample;
  start_acquisition();

  // a group read of one channel every 100 us
  while (longint'(cycle) + 45_000 < 4 * traffic_end) begin
    wait_cycles(45_000);
    read_group(int'((cycle / 45_000) % NumChannels), flux, lost, sent, resident);
  end
  wait_sample(param("end") - 100);
  stop_acquisition();

  // Events still open at the stop run to their close and are reported, and a
  // saturated one holds its report for the whole hold-off. FLUX is final only
  // once STATUS.STOPPED is set.
  wait_stream_idle(256, 100_000);
  wait_status(StatusStopped, 1'b1, 4 * 8_000 + 100_000);

  // Nothing may be lost with the link unlimited, and at least a third of the
  // offered pulses must be events (dead time takes about 45 %). LIVE goes to
  // the model.
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    expect_count($sformatf("LOST(%0d)", channel), lost, 0);
    if (longint'(flux) < (traffic_end - first_sample) * 200_000 / 112_500_000 / 3) begin
      fail($sformatf("FLUX(%0d) only %0d in a 200 kcps flare", channel, flux));
    end
    apb_read(LIVE(channel), live);
    flux_at_end[channel] = flux;
  end

  if (params.exists("spec_period")) begin
    spectra_disable();
    wait_spectra_stopped(4 * (param("spec_period") + 1) * SamplesPerMs);
    expect_spectra_complete(1);
    for (int channel = 0; channel < NumChannels; channel++) totals[channel] = 0;
    spectra_of(-1, all);
    foreach (all[index]) totals[all[index].channel] += spectrum_total(all[index]);
    for (int channel = 0; channel < NumChannels; channel++) begin
      expect_count($sformatf("spectrum totals of channel %0d against FLUX", channel),
                   totals[channel], flux_at_end[channel]);
    end
  end
endtask
