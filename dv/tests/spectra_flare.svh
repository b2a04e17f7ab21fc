// Spectra under 200 kcps on every channel with two dual-gain detectors and a
// discarding veto, over two 1 ms integrations

task automatic test_spectra_flare();
  channel_counts_t flux;
  spectrum_t all[$];
  longint unsigned totals[NumChannels];
  logic [31:0] status;
  int cpd_channel;

  cpd_channel = int'(param("cpd_channel"));
  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  apb_write(PAIR(0), pair(0, 1));
  apb_write(PAIR(1), pair(2, 3));
  apb_write(CPD_MASK, 32'(1 << cpd_channel));
  apb_write(VETO, veto(int'(param("veto_window")), 1'b1));
  commit_and_wait();
  spectra_enable(1, 16'hFFFF);

  // Acquisition runs only inside the two integrations, so FLUX at the end is
  // what they counted.
  wait_sample(boundary_sample(1) + 100);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE after boundary 1", status[StatusSpecActive], 1'b1);
  start_acquisition();
  wait_sample(boundary_sample(2) + 10_000);
  spectra_disable();
  wait_sample(boundary_sample(3) - 4000);
  stop_acquisition();
  wait_status(StatusStopped, 1'b1, 40_000);
  read_all_flux(flux);
  wait_spectra(2 * NumChannels, 60_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  expect_readout(0, 16'hFFFF);
  expect_readout(1, 16'hFFFF);
  foreach (totals[channel]) totals[channel] = 0;
  spectra_of(-1, all);
  foreach (all[index]) begin
    totals[all[index].channel] += spectrum_total(all[index]);
    expect_flag($sformatf("EXTENDED of channel %0d integration %0d", all[index].channel,
                          all[index].number), all[index].extended, 1'b0);
    expect_count($sformatf("length of channel %0d integration %0d", all[index].channel,
                           all[index].number), all[index].length, SpecSamplesPerMs);
  end
  for (int channel = 0; channel < NumChannels; channel++) begin
    expect_count($sformatf("spectrum totals of channel %0d against FLUX", channel),
                 totals[channel], flux[channel]);
    if (channel != 1 && channel != 3 && flux[channel] < 100) fail($sformatf("FLUX(%0d) only %0d at 200 kcps", channel,
                                            flux[channel]));
  end
endtask
