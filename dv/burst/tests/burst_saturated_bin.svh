// Counts flooded past 65,535, ending at 65,535 and at 65,534: SATURATED_BINS, its interrupt and the record

task automatic test_burst_saturated_bin();
  logic [31:0] value;

  power_on();
  configure(IrqSaturated);
  apb_read(ID, value);
  apb_read(VERSION, value);
  enable_at(param("enable_at"));

  run_until(param("before_read_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS before the flooded bin's result", value, 0);
  expect_value("irq before the flooded bin's result", irq, 0);

  run_until(param("first_read_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after the flooded bin", value, param("first_saturated"));
  expect_value("irq after the flooded bin", irq, 1);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS.SATURATED", value & IrqSaturated, IrqSaturated);
  read_record();
  apb_read(REC_S(1), value);
  expect_value("S of the 65,534 count", value, 65_534);
  apb_read(REC_S(0), value);
  expect_value("S of four saturated counts", value, 4 * 65_535);
  apb_write(IRQ_STATUS, IrqSaturated);
  @(posedge clk);
  expect_value("irq after the clear", irq, 0);

  run_until(param("second_read_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after the second flood", value, param("second_saturated"));
  expect_value("irq after the second flood", irq, 1);
  read_record();
  run_until(param("end") - 1000);
endtask
