// A baseline upset holds the trigger open until MAX_DURATION

task automatic test_forced_close();
  event_t found[$];

  bring_up();
  apb_write(CH_THR(6), thr(40, 64));
  apb_write(CH_MODE(6), BASELINE_SUB);
  apb_write(MAX_DURATION, 15750);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("upset_end") + 9000);
  wait_stream_idle(64, 100_000);

  // forced ultrawide event, then two normal ones after recovery
  events_of(6, found);
  expect_count("channel 6 events", found.size(), 3);
  if (found.size() >= 1) begin
    expect_count("first event class", event_class_of(found[0].header), CLASS_ULTRAWIDE);
    expect_flag("first event FORCED", event_forced(found[0].header), 1'b1);
    expect_count("first event duration field", event_duration(found[0].header), duration_field(15750
                 ));
  end
  for (int index = 1; index < found.size(); index++) begin
    expect_count($sformatf("event %0d class", index), event_class_of(found[index].header),
                 CLASS_NORMAL);
    expect_flag($sformatf("event %0d FORCED", index), event_forced(found[index].header), 1'b0);
  end
endtask
