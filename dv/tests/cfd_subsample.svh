// Reference pulses at random sub-sample arrivals and heights, one at a time
// per channel. The timing figures are measured by the check after the run.

task automatic test_cfd_subsample();
  event_t found[$];

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(CFD, cfd(param("cfd_delay"), 4, 16, param("cfd_arm")));
  commit_and_wait();
  start_acquisition();

  wait_sample(param("last_pulse") + 1000);
  wait_stream_idle(64, 100_000);

  // every pulse is an event timed by its own crossing
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    expect_count($sformatf("channel %0d events", channel), found.size(),
                 param("pulses_per_channel"));
    foreach (found[index]) begin
      expect_flag($sformatf("channel %0d event %0d NO_CFD", channel, index),
                  event_no_cfd(found[index].header), 1'b0);
    end
  end
endtask
