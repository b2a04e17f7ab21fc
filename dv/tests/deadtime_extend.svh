// A pulse starting inside dead time extends it

task automatic test_deadtime_extend();
  event_t found[$];
  logic [31:0] live_before;
  logic [31:0] live_after;
  logic [31:0] flux;
  longint first;
  longint third;
  longint live_limit;
  int spacing;

  first = param("first");
  third = param("third");
  bring_up();
  apb_write(CH_THR(3), thr(40, 64));
  apb_write(CH_MODE(3), BASELINE_SUB);
  apb_write(NORMAL_DEADTIME, 450);
  commit_and_wait();
  start_acquisition();

  // LIVE from 200 samples before the first pulse to 1000 after the third must
  // leave out at least the first dead time and the extension by the second
  // pulse (the model checks the exact count)
  wait_sample(first - 200);
  apb_read(FLUX(3), flux);
  apb_read(LIVE(3), live_before);
  wait_sample(third + 1000);
  wait_stream_idle(64, 100_000);
  apb_read(FLUX(3), flux);
  apb_read(LIVE(3), live_after);
  live_limit = third + 1200 - first - 450 - 300;
  if (longint'(live_after - live_before) > live_limit) begin
    fail($sformatf("LIVE(3) grew by %0d, more than %0d", live_after - live_before, live_limit));
  end

  events_of(3, found);
  expect_count("channel 3 events", found.size(), 2);
  foreach (found[index]) begin
    expect_count("channel 3 class", event_class_of(found[index].header), CLASS_NORMAL);
  end
  if (found.size() == 2) begin
    spacing = int'(event_ptime(found[1].body) - event_ptime(found[0].body));
    if (spacing < third - first - 8) fail("the second event is not the third pulse");
  end
endtask
