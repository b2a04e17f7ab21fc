// Pulses inside a saturated pulse's hold-off, one of them saturating again

task automatic test_sat_in_holdoff();
  event_t found[$];

  bring_up();
  apb_write(CH_THR(5), thr(40, 64));
  apb_write(SAT_HOLDOFF, 7875);
  commit_and_wait();
  start_acquisition();
  wait_sample(param("after") + 2000);
  wait_stream_idle(64, 100_000);

  // the saturated event, then only the pulse after every hold-off
  events_of(5, found);
  expect_count("channel 5 events", found.size(), 2);
  if (found.size() == 2) begin
    expect_count("first event class", event_class_of(found[0].header), CLASS_SATURATED);
    expect_count("last event class", event_class_of(found[1].header), CLASS_NORMAL);
    if (found[1].last_cycle < 4 * param("after")) fail("the normal event is not the last pulse");
  end
endtask
