// Single and double flips in the accumulating bank and in the bank being read out

// Bin that a channel's events have filled most so far
function automatic int busiest_bin(input int channel, input logic [31:0] bin_map);
  spec_counts_t counts;
  stream_histogram(channel, 0, 64'hFFFF_FFFF_FFFF, bin_map, counts);
  return peak_bin(counts);
endfunction

task automatic test_spectra_ecc();
  localparam int UnusedBin = 505;
  bin_maps_t maps;
  channel_counts_t flux[4];
  spectrum_t spectrum;
  spec_counts_t expected;
  logic [31:0] value;
  int busy_bins[NumChannels];
  int flips;
  logic [15:0] uncorrectable;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  apb_write(IRQ_MASK, IrqAll);
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  // Integration 0 accumulates in bank 0. A single flip lands in a filled bin
  // of channel 1 and a double flip in a filled bin of channel 4, both read by
  // the next increment, and a double flip in an empty bin of channel 6, which
  // only the readout reads.
  wait_sample(param("flip_at"));
  foreach (busy_bins[channel]) busy_bins[channel] = busiest_bin(channel, maps[channel]);
  flip_spectrum_bin(1, 0, busy_bins[1], 1);
  flip_spectrum_bin(4, 0, busy_bins[4], 2);
  flip_spectrum_bin(6, 0, UnusedBin, 2);
  flips = 3;
  flux_before_boundary(2, flux[2]);

  // While bank 0 is read out, a double flip in channel 15's busiest bin and
  // a single flip in channel 14's, whose packets are still to come.
  wait_spectra(1, 20_000);
  flip_spectrum_bin(15, 0, busy_bins[15], 2);
  flip_spectrum_bin(14, 0, busy_bins[14], 1);
  flips += 2;
  wait_spectra(NumChannels, 20_000);
  apb_read(SPEC_ERRORS, value);
  expect_count("SPEC_ERRORS.CORRECTED after readout 0", value[15:0], 2);
  expect_count("SPEC_ERRORS.UNCORRECTABLE after readout 0", value[31:16], 3);

  // Integration 1 accumulates in bank 1, where channel 8 gets a single flip.
  wait_sample(boundary_sample(2) + 20_000);
  spectra_disable();
  wait_sample(param("flip_at_late"));
  flip_spectrum_bin(8, 1, busiest_bin(8, maps[8]), 1);
  flips++;
  flux_before_boundary(3, flux[3]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  apb_read(SPEC_ERRORS, value);
  expect_count("SPEC_ERRORS.CORRECTED", value[15:0], 3);
  expect_count("SPEC_ERRORS.UNCORRECTABLE", value[31:16], 3);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SPEC_SINGLE", value[IrqSpecSingle], 1'b1);
  expect_flag("IRQ_STATUS.SPEC_DOUBLE", value[IrqSpecDouble], 1'b1);
  if (spec_flip_reads < flips) begin
    fail($sformatf("%0d reads of %0d flipped bank words", spec_flip_reads, flips));
  end

  // Each uncorrectable word is flagged in the integration its bank held,
  // and corrected words leave the counts exact.
  uncorrectable = 16'h8050;
  for (int number = 0; number < 2; number++) begin
    expect_readout(number, 16'hFFFF);
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (!spectrum_of(channel, number, spectrum)) continue;
      expect_flag($sformatf("UNCORRECTABLE of channel %0d integration %0d", channel, number),
                  spectrum.uncorrectable, number == 0 && uncorrectable[channel]);
      stream_histogram(channel, spectrum.start, spectrum.length, maps[channel], expected);
      if (number == 0 && channel == 4) begin
        if (spectrum.counts[busy_bins[4]] == 0 || spectrum.counts[busy_bins[4]] >= expected[busy_bins[4]]) begin
          fail($sformatf("channel 4 bin %0d holds %0d after a restart, the stream gives %0d",
                         busy_bins[4], spectrum.counts[busy_bins[4]], expected[busy_bins[4]]));
        end
        expected[busy_bins[4]] = spectrum.counts[busy_bins[4]];
      end
      if (number == 0 && channel == 6 && expected[UnusedBin] != 0) begin
        fail($sformatf("bin %0d of channel 6 was meant to stay empty", UnusedBin));
      end
      if (number == 0 && channel == 15) expected[busy_bins[15]] = 0;
      expect_spectrum($sformatf("spectrum after flips"), spectrum, expected);
      if (number == 0 && channel != 4 && channel != 15 || number == 1) begin
        expect_count($sformatf("integration %0d channel %0d total against the FLUX increase",
                               number, channel), spectrum_total(spectrum),
                     flux[number+2][channel] - flux[number+1][channel]);
      end
    end
  end
endtask
