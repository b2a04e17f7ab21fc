// Pulses shaped like the reference document's at random sub-sample arrivals
// and heights, one at a time per channel. Small pulses may leave no crossing,
// so the check after the run measures the timing and the NO_CFD share.

task automatic test_cfd_reference_shape();
  event_t found[$];

  bring_up();
  apb_write(CFD, cfd(param("cfd_delay"), 4, 16, param("cfd_arm")));
  commit_and_wait();
  start_acquisition();

  wait_sample(param("last_pulse") + 1500);
  wait_stream_idle(64, 100_000);

  // one event a pulse
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    expect_count($sformatf("channel %0d events", channel), found.size(),
                 param("pulses_per_channel"));
  end
endtask
