// FLUSH with events resident in integration 0, and again while integration
// 0 is read out with a spectrum packet held on the stream

task automatic read_flux_lost(output channel_counts_t flux, output channel_counts_t lost);
  logic [31:0] flux_now, lost_now, sent, resident;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux_now, lost_now, sent, resident);
    flux[channel] = flux_now;
    lost[channel] = lost_now;
  end
endtask

task automatic flush_and_wait();
  logic [31:0] status;
  longint unsigned start;
  apb_write(CMD, FLUSH);
  start = apb_last_cycle;
  forever begin
    apb_read(STATUS, status);
    if (!status[StatusFlushBusy]) break;
    if (cycle - start > 40_000) begin
      fail("STATUS.FLUSH_BUSY still set 40000 cycles after FLUSH");
      break;
    end
    wait_cycles(16);
  end
  note($sformatf("flush done after %0d cycles", cycle - start));
endtask

task automatic test_spectra_flush();
  bin_maps_t maps;
  channel_counts_t flux[4];
  channel_counts_t lost[4];
  spectrum_t spectrum;
  spec_counts_t expected;
  logic [31:0] flux_now, lost_now, sent, resident;
  logic [31:0] held_header;
  longint resident_total;
  longint missing;
  longint lost_total;
  string what;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  wait_sample(boundary_sample(1) - 1200);
  read_flux_lost(flux[1], lost[1]);

  // events build up behind the stalled sink, then the flush removes them
  wait_sample(param("stall"));
  sink_never_ready();
  wait_sample(param("flush") - 200);
  resident_total = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux_now, lost_now, sent, resident);
    resident_total += resident;
  end
  if (resident_total < 16) fail($sformatf("only %0d events resident before the flush", resident_total));
  wait_sample(param("flush"));
  flush_and_wait();
  sink_always_ready();
  wait_sample(boundary_sample(2) - 1200);
  read_flux_lost(flux[2], lost[2]);

  // The second flush comes while a spectrum packet of integration 0 is held
  // on the stalled stream. It must complete, and the readout go on.
  wait_sample(param("readout_stall"));
  sink_never_ready();
  wait_sample(param("readout_flush"));
  if (tvalid !== 1'b1 || u_sink.words.size() == 0 || !is_spec_packet(u_sink.words[0])) begin
    fail("no spectrum packet is held on the stream at the second flush");
    held_header = '0;
  end else begin
    held_header = u_sink.words[0];
  end
  flush_and_wait();
  sink_always_ready();
  wait_sample(boundary_sample(2) + 60_000);
  spectra_disable();
  wait_sample(boundary_sample(3) - 1200);
  read_flux_lost(flux[3], lost[3]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // The spectra count every report that reached admission, so each bin holds
  // at least the events on the stream, and the events missing from it are
  // those LOST to the flush.
  for (int number = 0; number < 2; number++) begin
    expect_readout(number, 16'hFFFF);
    lost_total = 0;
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
      missing = 0;
      foreach (expected[bin]) begin
        if (spectrum.counts[bin] < expected[bin]) begin
          fail($sformatf("%s: bin %0d holds %0d, fewer than the %0d events on the stream", what,
                         bin, spectrum.counts[bin], expected[bin]));
        end
        missing += longint'(spectrum.counts[bin]) - longint'(expected[bin]);
      end
      expect_count({what, " counts missing from the stream against the LOST increase"}, missing,
                   lost[number+2][channel] - lost[number+1][channel]);
      lost_total += lost[number+2][channel] - lost[number+1][channel];
    end
    if (lost_total == 0) fail($sformatf("the flush in integration %0d removed nothing", number));
  end
  expect_counts_seen(0);
  expect_counts_seen(1);
  if (held_header != '0) begin
    spectrum_t all[$];
    int held;
    held = 0;
    spectra_of(-1, all);
    foreach (all[index]) begin
      if (all[index].first_cycle < command_act_edge && all[index].last_cycle > command_act_edge) held++;
    end
    expect_count("spectrum packets on the stream across the second flush", held, 1);
  end
endtask
