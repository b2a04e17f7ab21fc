// A line on every channel, at an amplitude of its own, over two integrations

task automatic test_spectra_line();
  bin_maps_t maps;
  channel_counts_t flux[4];
  spectrum_t spectrum;
  event_t found[$];
  longint unsigned times[$];
  int energies[$];
  int median_bin;
  int peak;
  logic [31:0] status;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);

  // integrations 0 and 1 open at boundaries 1 and 2, and the disable ends
  // the second at boundary 3
  for (int boundary = 1; boundary <= 3; boundary++) begin
    flux_before_boundary(boundary, flux[boundary]);
    if (boundary == 2) begin
      wait_sample(boundary_sample(2) + 20_000);
      spectra_disable();
    end
  end
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  for (int number = 0; number < 2; number++) begin
    check_integration(number, number + 1, number + 2, 16'hFFFF, maps, flux[number+1],
                      flux[number+2], 1'b0, 16'h0);
    expect_counts_seen(number);
  end

  // The peak lies in the bin of the channel's median energy or next to it.
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (!spectrum_of(channel, 0, spectrum)) continue;
    event_times(channel, found, times);
    energies.delete();
    foreach (found[index]) begin
      if (event_class_of(found[index].header) == CLASS_NORMAL)
        energies.push_back(int'(event_payload(found[index].header) [15:0]));
    end
    if (energies.size() == 0) begin
      fail($sformatf("channel %0d sent no NORMAL event", channel));
      continue;
    end
    energies.sort();
    median_bin = spec_bin_of(CLASS_NORMAL, energies[energies.size()/2], maps[channel]);
    peak = peak_bin(spectrum.counts);
    if (peak < median_bin - 1 || peak > median_bin + 1) begin
      fail($sformatf("channel %0d: peak in bin %0d, the median energy %0d is in bin %0d", channel,
                     peak, energies[energies.size()/2], median_bin));
    end
    if (median_bin <= SpecBinUnderflow || median_bin >= SpecBinOverflow) begin
      fail($sformatf("channel %0d: the line falls in bin %0d, outside the energy bins", channel,
                     median_bin));
    end
  end

  // spectra stopped after the last readout
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE after the last integration", status[StatusSpecActive], 1'b0);
endtask
