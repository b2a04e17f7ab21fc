// A trigger in every short bin until the number wraps, then 17 flooded bins that take SATURATED_BINS past
// 255, then bins of 400,000 cycles

task automatic test_burst_saturated_count();
  logic [31:0] value;

  power_on();
  configure(IrqSaturated);
  enable_at(param("enable_at"));

  run_until(param("wrap_read_at"));
  read_record();
  if (pulses.size() < 257) fail($sformatf("%0d trigger pulses in the short bins, too few to wrap the number",
                                          pulses.size()));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after the short bins", value, 0);

  run_until(param("flood_commit_at") - 200);
  write_settings("flood_");
  commit_at(param("flood_commit_at"));

  run_until(param("saturated_239_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after 15 flooded bins", value, 239);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS.SATURATED", value & IrqSaturated, IrqSaturated);
  apb_write(IRQ_STATUS, IrqSaturated);
  run_until(param("saturated_255_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after 16 flooded bins", value, 255);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS.SATURATED after a clear", value & IrqSaturated, IrqSaturated);
  read_record();

  run_until(param("long_commit_at") - 200);
  write_settings("long_");
  commit_at(param("long_commit_at"));
  run_until(param("saturated_271_at"));
  apb_read(SATURATED_BINS, value);
  expect_value("SATURATED_BINS after 17 flooded bins", value, 271);
  read_record();

  while (cycle + param("long_cycles") / 2 < param("long_read_at")) begin
    run_until(cycle + param("long_cycles") / 2);
    read_status_registers();
  end
  run_until(param("long_read_at"));
  apb_read(BIN_CYCLES, value);
  expect_value("BIN_CYCLES", value, param("long_cycles"));
  read_record();
  run_until(param("end") - 1000);
endtask
