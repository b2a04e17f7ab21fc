// ACQ_EN cleared with events open just before boundary 2 and set again in
// the middle of integration 1

// The one event of a channel opened in [low, high), -1 when there is none or more
function automatic longint event_between(input int channel, input longint unsigned low,
                                         input longint unsigned high, output event_t found);
  event_t all[$];
  longint unsigned times[$];
  int seen;
  seen = 0;
  event_times(channel, all, times);
  foreach (all[index]) begin
    if (times[index] >= low && times[index] < high) begin
      found = all[index];
      seen++;
    end
  end
  return seen;
endfunction

task automatic test_spectra_acq_disable();
  bin_maps_t maps;
  channel_counts_t flux[4];
  spectrum_t spectrum;
  spec_counts_t expected;
  event_t late;
  logic [31:0] status;
  longint clear_index;
  longint resume_index;
  longint events;
  int late_bin[NumChannels];
  string what;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);
  flux_before_boundary(2, flux[2]);

  // the clear lands while the late channels' pulses are open
  wait_sample(param("clear_at"));
  stop_acquisition();
  clear_index = param("clear_at") - lock_sample;
  wait_sample(boundary_sample(2) + 2000);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE with acquisition off", status[StatusSpecActive], 1'b1);
  wait_status(StatusStopped, 1'b1, 40_000);
  wait_sample(param("resume"));
  start_acquisition();
  resume_index = param("resume") - lock_sample;
  wait_sample(boundary_sample(2) + 60_000);
  spectra_disable();
  flux_before_boundary(3, flux[3]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // Each late event opens before the boundary and reports after it, so it
  // counts in integration 1. Nothing opens between the clear and the resume.
  for (int channel = 0; channel < NumChannels; channel++) begin
    late_bin[channel] = -1;
    events = event_between(channel, longint'(2 * SpecSamplesPerMs) - 200, 2 * SpecSamplesPerMs,
                           late);
    if (params.exists($sformatf("late_%0d", channel))) begin
      expect_count($sformatf("channel %0d events open across the clear", channel), events, 1);
      if (events == 1) begin
        late_bin[channel] = spec_bin_of(event_class_of(late.header),
                                        int'(event_payload(late.header) [15:0]), maps[channel]);
      end
    end else begin
      expect_count($sformatf("channel %0d events just before boundary 2", channel), events, 0);
    end
    expect_count($sformatf("channel %0d events opened with acquisition off", channel),
                 event_between(channel, clear_index + 2, resume_index, late), 0);
  end

  for (int number = 0; number < 2; number++) begin
    expect_readout(number, 16'hFFFF);
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (!spectrum_of(channel, number, spectrum)) continue;
      what = $sformatf("integration %0d channel %0d", number, channel);
      expect_count({what, " start"}, spectrum.start, longint'(number + 1) * SpecSamplesPerMs);
      expect_count({what, " length"}, spectrum.length, SpecSamplesPerMs);
      expect_count({what, " total against the FLUX increase"}, spectrum_total(spectrum),
                   flux[number+2][channel] - flux[number+1][channel]);
      expect_flag({what, " EXTENDED"}, spectrum.extended, 1'b0);
      expect_flag({what, " SETTINGS"}, spectrum.settings, 1'b0);
      expect_flag({what, " UNCORRECTABLE"}, spectrum.uncorrectable, 1'b0);
      stream_histogram(channel, spectrum.start, spectrum.length, maps[channel], expected);
      if (late_bin[channel] >= 0) begin
        if (number == 0) expected[late_bin[channel]]--;
        else expected[late_bin[channel]]++;
      end
      expect_spectrum(what, spectrum, expected);
      // acquisition was off for the first 50,000 samples of integration 1
      if (number == 1 && spectrum.live > spectrum.length - (resume_index - 2 * SpecSamplesPerMs)) begin
        fail($sformatf("%s: %0d live samples, though acquisition was off for %0d of %0d", what,
                       spectrum.live, resume_index - 2 * SpecSamplesPerMs, spectrum.length));
      end
    end
  end
  expect_counts_seen(0);
  expect_counts_seen(1);
endtask
