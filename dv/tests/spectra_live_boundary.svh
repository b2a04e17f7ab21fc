// Dead time that ends or starts exactly at a boundary, on every slot, over
// three integrations

// Dead samples that a span [open, open + deadtime) puts into [low, high)
function automatic longint dead_overlap(input longint open, input longint deadtime,
                                        input longint low, input longint high);
  longint first;
  longint last;
  first = open > low ? open : low;
  last = open + deadtime < high ? open + deadtime : high;
  return last > first ? last - first : 0;
endfunction

task automatic test_spectra_live_boundary();
  spectrum_t spectrum;
  longint deadtime;
  longint opens[5][NumChannels];
  longint length;
  longint nominal;
  longint dead;
  int must_differ[NumSlots];

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  deadtime = param("deadtime");
  apb_write(NORMAL_DEADTIME, 32'(deadtime));
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);

  // integrations 0 to 2 open at boundaries 1 to 3, and the disable ends the
  // last at boundary 4
  wait_sample(boundary_sample(3) + 10_000);
  spectra_disable();
  wait_sample(boundary_sample(4) + 2000);
  wait_spectra(3 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // opens relative to their boundary, corrected for the measured lock
  for (int boundary = 1; boundary <= 4; boundary++) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      opens[boundary][channel] = param($sformatf("open_%0d_%0d", boundary, channel)) +
          param("lock_guess") - lock_sample;
    end
  end

  foreach (must_differ[slot]) must_differ[slot] = 0;
  length = SpecSamplesPerMs;
  for (int number = 0; number < 3; number++) begin
    expect_readout(number, 16'hFFFF);
    for (int channel = 0; channel < NumChannels; channel++) begin
      string what;
      if (!spectrum_of(channel, number, spectrum)) continue;
      what = $sformatf("integration %0d channel %0d", number, channel);
      expect_count({what, " length"}, spectrum.length, length);
      if (spectrum.live > spectrum.length) begin
        fail($sformatf("%s: %0d live samples in %0d", what, spectrum.live, spectrum.length));
        continue;
      end

      // The integration runs from boundary number + 1 to number + 2. Each
      // pulse is dead for deadtime samples from its open, and a middle pulse
      // lies wholly inside. This is exact because the stimulus' quiet
      // stretches never reach the threshold.
      nominal = deadtime * param($sformatf("middle_%0d_%0d", number, channel));
      nominal += dead_overlap(opens[number+1][channel], deadtime, 0, length);
      nominal += dead_overlap(opens[number+2][channel], deadtime, -length, 0);
      dead = longint'(spectrum.length - spectrum.live);
      expect_count({what, " dead samples"}, dead, nominal);
      if (nominal > 0) begin
        must_differ[channel%NumSlots]++;
        if (spectrum.live == spectrum.length) begin
          fail($sformatf("%s: every sample live, though the stimulus puts %0d dead samples there",
                         what, nominal));
        end
      end
    end
  end

  foreach (must_differ[slot]) begin
    if (must_differ[slot] == 0) fail($sformatf("no integration of slot %0d must hold dead time", slot));
  end
endtask
