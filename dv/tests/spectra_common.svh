// Shared steps of the spectrum tests

typedef logic [31:0] bin_maps_t[NumChannels];
typedef longint unsigned channel_counts_t[NumChannels];

// A different offset and shift on every channel. The line energies run from
// about 6,000 on channel 0 to 26,000 on channel 15, so every line falls
// inside the energy bins.
function automatic logic [31:0] line_bin_map(input int channel);
  return spec_bins(64 * channel, 6 + channel % 2);
endfunction

task automatic set_line_bins(output bin_maps_t maps);
  for (int channel = 0; channel < NumChannels; channel++) begin
    maps[channel] = line_bin_map(channel);
    set_spectrum_bins(channel, maps[channel][15:0], maps[channel][19:16]);
  end
endtask

// Read FLUX of every channel in the quiet stretch before a boundary.
task automatic flux_before_boundary(input int boundary, output channel_counts_t flux);
  wait_sample(boundary_sample(boundary) - 1200);
  read_all_flux(flux);
endtask

// One integration of a regular run, opened at boundary first and closed at
// boundary last, against the FLUX read before both and, where every report
// lies away from the boundaries, against the events on the stream.
function automatic void check_integration(input int number, input int first, input int last,
                                          input logic [15:0] mask, input bin_maps_t maps,
                                          input channel_counts_t flux_open,
                                          input channel_counts_t flux_close,
                                          input bit extended, input logic [15:0] settings);
  check_integration_at(number, longint'(first) * SpecSamplesPerMs,
                       longint'(last - first) * SpecSamplesPerMs, mask, maps, flux_open,
                       flux_close, extended, settings);
endfunction

// The same with the start time and length given, for runs with a TIME_SET
function automatic void check_integration_at(input int number, input longint unsigned start,
                                             input longint unsigned length,
                                             input logic [15:0] mask, input bin_maps_t maps,
                                             input channel_counts_t flux_open,
                                             input channel_counts_t flux_close,
                                             input bit extended, input logic [15:0] settings);
  spectrum_t spectrum;
  spec_counts_t expected;
  string what;
  expect_readout(number, mask);
  for (int channel = 0; channel < NumChannels; channel++) begin
    if (!mask[channel] || !spectrum_of(channel, number, spectrum)) continue;
    what = $sformatf("integration %0d channel %0d", number, channel);
    expect_count({what, " start"}, spectrum.start, start);
    expect_count({what, " length"}, spectrum.length, length);
    expect_count({what, " total against the FLUX increase"}, spectrum_total(spectrum),
                 flux_close[channel] - flux_open[channel]);
    expect_flag({what, " EXTENDED"}, spectrum.extended, extended);
    expect_flag({what, " SETTINGS"}, spectrum.settings, settings[channel]);
    expect_flag({what, " UNCORRECTABLE"}, spectrum.uncorrectable, 1'b0);
    stream_histogram(channel, spectrum.start, spectrum.length, maps[channel], expected);
    expect_spectrum(what, spectrum, expected);
  end
endfunction

// Reports must go somewhere: a run whose spectra are all empty checks nothing.
function automatic void expect_counts_seen(input int number);
  spectrum_t all[$];
  longint unsigned total;
  total = 0;
  spectra_of(-1, all);
  foreach (all[index]) if (all[index].number == number) total += spectrum_total(all[index]);
  if (total == 0) fail($sformatf("integration %0d counted no report", number));
endfunction

// Wait until spectra have stopped and the last bank has been sent and cleared.
task automatic wait_spectra_stopped(input longint limit);
  wait_status(StatusSpecActive, 1'b0, limit);
  wait_status(StatusSpecBusy, 1'b0, limit);
endtask

// Every integration since reset was sent whole, and none was deferred.
task automatic expect_spectra_complete(input int least_integrations);
  spectrum_t all[$];
  logic [31:0] overruns;
  int last_number;
  spectra_of(-1, all);
  last_number = -1;
  foreach (all[index]) if (all[index].number > last_number) last_number = all[index].number;
  if (last_number + 1 < least_integrations) begin
    fail($sformatf("%0d integrations sent, expected at least %0d", last_number + 1,
                   least_integrations));
  end
  for (int number = 0; number <= last_number; number++) expect_readout(number, 16'hFFFF);
  apb_read(SPEC_OVERRUNS, overruns);
  expect_count("SPEC_OVERRUNS", overruns[15:0], 0);
endtask
