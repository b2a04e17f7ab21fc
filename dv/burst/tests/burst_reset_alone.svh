// A reset of the block alone in mid-traffic, with a pass in progress, then an APB access and a feed
// entry in the first cycle after it

task automatic test_burst_reset_alone();
  logic [31:0] value;
  logic slverr;
  int count_before;

  power_on();
  configure();
  enable_at(param("enable_at"));
  run_until(param("first_result") + 100);
  if (pulses.size() == 0) fail("no trigger before the reset");
  read_record();
  wait_edge(param("reset_at") - 2);
  count_before = pulses.size();
  reset_block(param("reset_release"));

  // setup phase in the first cycle after the internal reset
  wait_edge(param("first_cycle") - 2);
  apb_write_status(BIN_CYCLES, 4096, 4'hf, slverr);
  expect_value("PSLVERR on the first access after reset", slverr, 0);
  expect_value("setup phase of the first access", apb_setup_cycle, param("first_cycle"));
  apb_read(BIN_CYCLES, value);
  expect_value("BIN_CYCLES written in the first cycle after reset", value, 4096);
  apb_read(CTRL, value);
  expect_value("CTRL after reset", value, 0);
  apb_read(TESTS, value);
  expect_value("TESTS after reset", value, tests_value(10'h3ff, 4'hf, 4'hf, 2));
  read_all();
  if (pulses.size() != count_before) fail("trigger pulse after the reset, before the block was enabled");

  // settings again, and a trigger numbered 0
  configure();
  count_before = pulses.size();
  enable_at(param("reenable_at"));
  run_until(param("end") - 1000);
  if (pulses.size() == count_before) fail("no trigger after the reset");
  else expect_value("number of the first trigger after reset", pulses[count_before].value.number, 0);
endtask
