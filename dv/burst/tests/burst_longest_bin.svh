// One bin of 8,388,608 cycles, the longest, whose saturated count shows in its result cycle

task automatic test_burst_longest_bin();
  logic [31:0] value;

  power_on();
  configure(IrqSaturated);
  enable_at(param("enable_at"));
  run_until(param("boundary") - 100);
  apb_read(BIN_CYCLES, value);
  expect_value("BIN_CYCLES", value, 8_388_608);
  apb_read(BIN_NUMBER, value);
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS before the first boundary", value, 0);
  run_until(param("result") - 1);
  expect_value("irq in the cycle before the result cycle", irq, 0);
  run_until(param("result") + 20);
  expect_value("irq after the result cycle", irq, 1);
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after the longest bin", value, 1);
  read_all();
  run_until(param("end") - 1000);
endtask
