// Events on lane 0 whose flat-top sample follows a valid gap of the lane,
// with the same pulses on lane 1 and no gap there. The stream check compares
// every energy with the model.

task automatic test_gap_energy();
  event_t found[$];

  bring_up();
  start_acquisition();

  for (int round = 0; round < param("rounds"); round++) begin
    wait_past_edge(param($sformatf("gap_at_%0d", round)) - 400);
    lane_gap(0, param($sformatf("gap_at_%0d", round)), param($sformatf("gap_cycles_%0d", round)));
  end

  wait_sample(param("last_pulse") + 1500);
  wait_stream_idle(64, 100_000);

  // one event a pulse, gap or not
  for (int channel = 0; channel < 8; channel++) begin
    events_of(channel, found);
    expect_count($sformatf("channel %0d events", channel), found.size(), param("rounds"));
  end
endtask
