// Three equal pulses, the second in dead time: the third is piled up

task automatic test_deadtime_pileup();
  event_t found[$];
  int spacing;

  // a long shaping window, so the second pulse falls in the third's
  bring_up();
  apb_write(CH_THR(11), thr(40, 64));
  apb_write(CH_MODE(11), BASELINE_SUB);
  apb_write(CH_SHAPE(11), shape(128, 128, 0));
  apb_write(ENERGY, energy(200, 8, 8));
  apb_write(NORMAL_DEADTIME, 450);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("third") + 2000);
  wait_stream_idle(64, 100_000);
  events_of(11, found);
  expect_count("channel 11 events", found.size(), 2);
  if (found.size() == 2) begin
    expect_flag("first event PILED_UP", event_piled_up(found[0].header), 1'b0);
    expect_flag("third pulse PILED_UP", event_piled_up(found[1].header), 1'b1);
    spacing = int'(event_ptime(found[1].body) - event_ptime(found[0].body));
    if (spacing < param("third") - param("first") - 8)
      fail("the second event is not the third pulse");
  end
endtask
