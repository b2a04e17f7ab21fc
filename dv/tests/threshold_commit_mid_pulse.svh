// Raised thresholds committed while every channel is in mid-pulse

task automatic test_threshold_commit_mid_pulse();
  event_t found[$];
  longint spacing;
  longint first;
  int per_round[3];

  first   = param("first");
  spacing = param("spacing");
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();

  // The first round keeps the old thresholds, the small second round is
  // under the new THR_HI and the third round is seen again.
  wait_sample(param("commit_at"));
  set_all_thresholds(400, 800);
  apb_write(COMMIT, 1);
  wait_sample(first + 3 * spacing);
  wait_stream_idle(64, 100_000);
  wait_commit_done(1_000);

  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    per_round = '{0, 0, 0};
    foreach (found[index]) begin
      for (int round_index = 0; round_index < 3; round_index++) begin
        if (found[index].last_cycle > 4 * (first + round_index * spacing) &&
            found[index].last_cycle < 4 * (first + (round_index + 1) * spacing))
          per_round[round_index]++;
      end
    end
    expect_count($sformatf("channel %0d events of the first round", channel), per_round[0], 1);
    expect_count($sformatf("channel %0d events of the small round", channel), per_round[1], 0);
    expect_count($sformatf("channel %0d events of the last round", channel), per_round[2], 1);
  end
endtask
