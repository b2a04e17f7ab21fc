// Reports on every slot with report points just before, at and just after
// three boundaries, with steady traffic between them

task automatic test_spectra_swap_boundary();
  localparam longint Near = 200;
  spectrum_t spectrum;
  event_t found[$];
  longint unsigned times[$];
  longint unsigned totals[2][NumChannels];
  longint unsigned steady[2][NumChannels];
  int offsets[4][NumChannels];
  int fits[$];
  int lowest;
  int highest;
  int near_count;
  longint unsigned boundary_index;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  wait_sample(boundary_sample(2) + 10_000);
  spectra_disable();
  wait_sample(boundary_sample(3) + 2000);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // Offsets of the report points from the boundaries, by the stimulus' guess
  // of the report delay and the measured lock. Each channel has one event near each boundary,
  // and its other events lie plainly inside one integration.
  lowest = 1000;
  highest = -1000;
  for (int channel = 0; channel < NumChannels; channel++) begin
    for (int boundary = 1; boundary <= 3; boundary++) begin
      offsets[boundary][channel] = int'(param($sformatf("offset_%0d_%0d", boundary, channel))) +
          int'(param("lock_guess") - lock_sample);
      if (offsets[boundary][channel] < lowest) lowest = offsets[boundary][channel];
      if (offsets[boundary][channel] > highest) highest = offsets[boundary][channel];
    end
    event_times(channel, found, times);
    for (int number = 0; number < 2; number++) steady[number][channel] = 0;
    for (int boundary = 1; boundary <= 3; boundary++) begin
      boundary_index = longint'(boundary) * SpecSamplesPerMs;
      near_count = 0;
      foreach (times[index]) begin
        if (times[index] + Near >= boundary_index && times[index] < boundary_index + Near)
          near_count++;
      end
      expect_count($sformatf("events of channel %0d near boundary %0d", channel, boundary),
                   near_count, 1);
    end
    foreach (times[index]) begin
      for (int number = 0; number < 2; number++) begin
        if (times[index] >= longint'(number + 1) * SpecSamplesPerMs + Near &&
            times[index] + Near < longint'(number + 2) * SpecSamplesPerMs)
          steady[number][channel]++;
      end
    end
  end

  for (int number = 0; number < 2; number++) begin
    expect_readout(number, 16'hFFFF);
    for (int channel = 0; channel < NumChannels; channel++) begin
      totals[number][channel] = spectrum_of(channel, number, spectrum) ?
          spectrum_total(spectrum) : 0;
    end
  end

  // Exactly one report point threshold must separate, on every slot of every
  // lane and at every boundary, the reports counted after a boundary from
  // those counted before it.
  for (int threshold = lowest - 1; threshold <= highest + 1; threshold++) begin
    bit consistent;
    longint unsigned expected;
    consistent = 1'b1;
    for (int number = 0; number < 2; number++) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        expected = steady[number][channel] + (offsets[number+1][channel] >= threshold ? 1 : 0) +
            (offsets[number+2][channel] < threshold ? 1 : 0);
        if (totals[number][channel] != expected) consistent = 1'b0;
      end
    end
    if (consistent) fits.push_back(threshold);
  end
  if (fits.size() != 1) begin
    fail($sformatf("%0d report point thresholds fit the spectra totals, expected exactly one",
                   fits.size()));
  end else begin
    note($sformatf("reports at offset %0d and later count after each boundary", fits[0]));
    if (fits[0] - 1 < lowest || fits[0] + 1 > highest) begin
      fail($sformatf("threshold %0d leaves the offsets one either side of it untried (%0d to %0d)",
                     fits[0], lowest, highest));
    end
  end
endtask
