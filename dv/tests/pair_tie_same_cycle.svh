// Both reports of a pulse in one cycle on two lanes, in one sample period on
// one lane and in adjacent cycles, and the first report point as the limit
// of the saturation rule

task automatic test_pair_tie_same_cycle();
  pair_bring_up();
  apb_write(SAT_HOLDOFF, 16);
  apb_write(PAIR(0), pair(1, 5));
  apb_write(PAIR(1), pair(11, 10));
  apb_write(PAIR(2), pair(3, 12));
  apb_write(PAIR(3), pair(6, 15));
  apb_write(PAIR(4), pair(9, 13));
  apb_write(PAIR_WINDOW, 4);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("first") + param("rounds") * param("spacing") + 1000);
  wait_stream_idle(64, 100_000);

  // rounds: neither clipped (high kept), high clipped (low kept), low clipped
  expect_paired("two lanes, one slot", 1, 2, 2, 0, 1);
  expect_paired("two lanes, one slot", 5, 1, 1, 1, 2);
  expect_paired("one lane, low gain one slot ahead", 11, 2, 2, 0, 1);
  expect_paired("one lane, low gain one slot ahead", 10, 1, 1, 1, 2);
  expect_paired("slot 3 then slot 0", 3, 2, 2, 0, 1);
  expect_paired("slot 3 then slot 0", 12, 1, 1, 1, 2);
  expect_paired("adjacent slots of two lanes", 6, 2, 2, 0, 1);
  expect_paired("adjacent slots of two lanes", 15, 1, 1, 1, 2);

  // A clip at the low gain's report point keeps the low gain, one sample
  // later the high gain. An over-range sample after the high gain's close
  // counts only while its fall run has not qualified.
  expect_paired("saturated by R1", 13, 2, 2, 2, 2);
  expect_paired("saturated by R1", 9, 2, 2, 0, 2);
endtask
