// Pulses of the reference document's shape in Poisson arrivals at 200 kcps a
// channel, so that many land on the tail or undershoot of the pulse before
// and some pile up. The check after the run pairs events with arrivals and
// measures the timing.

task automatic test_cfd_reference_poisson();
  event_t found[$];

  bring_up();
  apb_write(CFD, cfd(param("cfd_delay"), 4, 16, param("cfd_arm")));
  commit_and_wait();
  start_acquisition();

  wait_sample(param("last_pulse") + 1500);
  wait_stream_idle(64, 100_000);

  // Pulses in dead time make no event. At this rate a quarter of them is
  // far below what the dead time of 450 samples leaves.
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    if (found.size() > param("pulses_per_channel") || found.size() < param("pulses_per_channel") / 4) begin
      fail($sformatf("channel %0d: %0d events of %0d pulses", channel, found.size(),
                     param("pulses_per_channel")));
    end
  end
endtask
