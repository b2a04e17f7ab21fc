// TIME_SET in the middle of integration 0 and on the sample of boundary 3

// The whole 48-bit count and the sample index of the cycle that TIME_NOW_LO
// reads, three cycles before the first cycle of its access phase
task automatic read_count_now(output longint unsigned count, output longint index);
  logic [31:0] low;
  logic [31:0] high;
  apb_read(TIME_NOW_LO, low);
  index = longint'((apb_setup_cycle + 1 - 3) / 4) - lock_sample;
  apb_read(TIME_NOW_HI, high);
  count = {high[23:0], low[23:0]};
endtask

task automatic stop_for_load(input longint unsigned value);
  stop_acquisition();
  wait_status(StatusStopped, 1'b1, 40_000);
  apb_write(TIME_LOAD_HI, 32'(value >> 24));
  apb_write(TIME_LOAD_LO, 32'(value & 48'hff_ffff));
endtask

// Histogram of a channel's events over [first, load) on the old count and
// over the rest of the integration on the loaded one
function automatic void histogram_across_load(input int channel, input longint unsigned first,
                                              input longint unsigned load_index,
                                              input longint unsigned loaded,
                                              input longint unsigned last,
                                              input logic [31:0] bin_map,
                                              output spec_counts_t counts);
  spec_counts_t after;
  stream_histogram(channel, first, load_index - first, bin_map, counts);
  stream_histogram(channel, loaded, last - load_index, bin_map, after);
  foreach (counts[bin]) counts[bin] += after[bin];
endfunction

task automatic test_spectra_time_set();
  bin_maps_t maps;
  channel_counts_t flux[5];
  spectrum_t spectrum;
  spec_counts_t expected;
  longint unsigned first_load;
  longint unsigned last_load;
  longint unsigned count;
  longint index;
  longint load_index;
  longint unsigned boundary_edge;
  string what;

  first_load = {24'(param("first_load_hi")), 24'(param("first_load_lo"))};
  last_load = {24'(param("last_load_hi")), 24'(param("last_load_lo"))};
  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  // a load in the middle of integration 0, which integration 1 starts from
  wait_sample(param("first_stop"));
  stop_for_load(first_load);
  apb_write(CMD, TIME_SET);
  wait_cycles(16);
  read_count_now(count, index);
  load_index = index - longint'(count - first_load);
  note($sformatf("count %012h loaded at sample %0d", first_load, load_index));
  if (load_index <= SpecSamplesPerMs || load_index >= 2 * SpecSamplesPerMs) begin
    fail($sformatf("the load at sample %0d is not inside integration 0", load_index));
  end
  start_acquisition();
  flux_before_boundary(2, flux[2]);

  // Stopped again, a load that lands on the first sample of boundary 3. The
  // write completes two to five cycles before that sample starts.
  wait_sample(param("last_stop"));
  stop_for_load(last_load);
  flux_before_boundary(3, flux[3]);
  boundary_edge = 4 * boundary_sample(3);
  wait_edge(boundary_edge - 7);
  apb_write(CMD, TIME_SET);
  if (apb_last_cycle + 2 <= boundary_edge - 4 || apb_last_cycle + 2 > boundary_edge) begin
    fail($sformatf("TIME_SET completed at cycle %0d, which does not load at boundary 3 (edge %0d)",
                   apb_last_cycle, boundary_edge));
  end
  start_acquisition();
  wait_sample(boundary_sample(3) + 20_000);
  read_count_now(count, index);
  expect_count("count 20,000 samples after boundary 3", count,
               last_load + longint'(index - 3 * SpecSamplesPerMs));
  spectra_disable();
  flux_before_boundary(4, flux[4]);
  wait_spectra(3 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // The length is counted in every integration. Integration 0 keeps the
  // start it opened with and holds events on both counts.
  expect_readout(0, 16'hFFFF);
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (!spectrum_of(channel, 0, spectrum)) continue;
    what = $sformatf("integration 0 channel %0d", channel);
    expect_count({what, " start"}, spectrum.start, SpecSamplesPerMs);
    expect_count({what, " length"}, spectrum.length, SpecSamplesPerMs);
    expect_count({what, " total against the FLUX increase"}, spectrum_total(spectrum),
                 flux[2][channel] - flux[1][channel]);
    expect_flag({what, " EXTENDED"}, spectrum.extended, 1'b0);
    expect_flag({what, " SETTINGS"}, spectrum.settings, 1'b0);
    expect_flag({what, " UNCORRECTABLE"}, spectrum.uncorrectable, 1'b0);
    histogram_across_load(channel, SpecSamplesPerMs, load_index, first_load, 2 * SpecSamplesPerMs,
                          maps[channel], expected);
    expect_spectrum(what, spectrum, expected);
  end
  check_integration_at(1, first_load + longint'(2 * SpecSamplesPerMs - load_index),
                       SpecSamplesPerMs, 16'hFFFF, maps, flux[2], flux[3], 1'b0, 16'h0);
  check_integration_at(2, last_load, SpecSamplesPerMs, 16'hFFFF, maps, flux[3], flux[4], 1'b0,
                       16'h0);
  for (int number = 0; number < 3; number++) expect_counts_seen(number);
endtask
