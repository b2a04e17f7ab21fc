// Dual-gain pair: high gain saturated, low gain in range

task automatic test_highgain_sat_lowgain_ok();
  event_t found_high[$];
  event_t found_low[$];
  logic [31:0] merged;

  bring_up();
  apb_write(CH_THR(4), thr(40, 64));
  apb_write(CH_THR(5), thr(40, 64));
  apb_write(PAIR(2), pair(4, 5));
  apb_write(PAIR_WINDOW, 8);
  commit_and_wait();
  start_acquisition();
  wait_sample(param("in_range") + 2000);
  wait_stream_idle(64, 100_000);

  // the saturated pulse goes out as low gain, the small one as high gain
  events_of(4, found_high);
  events_of(5, found_low);
  expect_count("low-gain events", found_low.size(), 1);
  expect_count("high-gain events", found_high.size(), 1);
  if (found_low.size() == 1) begin
    expect_flag("low-gain PAIRED", event_paired(found_low[0].header), 1'b1);
    expect_flag("low-gain GAIN_LOW", event_gain_low(found_low[0].header), 1'b1);
    expect_count("low-gain class", event_class_of(found_low[0].header), CLASS_NORMAL);
  end
  if (found_high.size() == 1) begin
    expect_flag("high-gain PAIRED", event_paired(found_high[0].header), 1'b1);
    expect_flag("high-gain GAIN_LOW", event_gain_low(found_high[0].header), 1'b0);
    if (found_high[0].last_cycle < 4 * param("in_range"))
      fail("the high-gain event is the saturated one");
  end
  apb_read(MERGED(4), merged);
  expect_count("MERGED(4)", merged, 1);
  apb_read(MERGED(5), merged);
  expect_count("MERGED(5)", merged, 1);
endtask
