// Reset released at each cycle phase, lane 1 one cycle late

task automatic test_frame_lock_phase();
  event_t found[$];
  longint round_length;
  logic [15:0] energies[NumChannels];
  logic [23:0] opens[NumChannels];

  round_length = param("round_length");
  for (int phase = 0; phase < 4; phase++) begin
    if (phase > 0) wait_sample(phase * round_length);
    bring_up(phase);
    note($sformatf("reset released at phase %0d", phase));
    commit_and_wait();
    start_acquisition();
    wait_sample(phase * round_length + round_length - 1000);
    wait_stream_idle(64, 100_000);

    // Amplitudes grow with the channel number, so the energies must too, and
    // the opens are 400 samples apart.
    for (int channel = 0; channel < NumChannels; channel++) begin
      events_of(channel, found);
      expect_count($sformatf("phase %0d channel %0d events", phase, channel), found.size(), 1);
      if (found.size() == 1) begin
        energies[channel] = event_payload(found[0].header) [15:0];
        opens[channel] = event_ptime(found[0].body);
      end else begin
        energies[channel] = '0;
        opens[channel] = '0;
      end
    end
    for (int channel = 1; channel < NumChannels; channel++) begin
      if (energies[channel] <= energies[channel-1]) begin
        fail($sformatf(
             "phase %0d: energy of channel %0d (%0d) not above channel %0d (%0d)",
             phase,
             channel,
             energies[channel],
             channel - 1,
             energies[channel-1]
             ));
      end
      if (int'(opens[channel] - opens[0]) < 400 * channel - 4 ||
          int'(opens[channel] - opens[0]) > 400 * channel + 4) begin
        fail($sformatf(
             "phase %0d: channel %0d opens %0d samples after channel 0, expected %0d",
             phase,
             channel,
             int'(opens[channel] - opens[0]),
             400 * channel
             ));
      end
    end
    read_all_groups();
  end
endtask
