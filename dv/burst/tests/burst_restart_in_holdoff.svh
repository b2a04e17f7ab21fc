// Live gaps inside a freeze: the restarts wait for the first pass after it

task automatic test_burst_restart_in_holdoff();
  logic [31:0] value;

  power_on();
  configure();
  enable_at(param("enable_at"));
  run_until(param("gap_read_at"));
  if (pulses.size() != 1) fail($sformatf("%0d triggers before the live gap, expected one", pulses.size()));
  apb_read(INST_STATE, value);
  expect_value("LIVE in the gap of instance 3", live_bits(value), 4'h7);
  apb_read(STATUS, value);
  expect_value("FROZEN in the gap", value[StatusFrozen], 1);

  run_until(param("pending_read_at"));
  apb_read(INST_STATE, value);
  expect_value("RESTART_PENDING after the gap's bin", pending_bits(value), 4'h8);
  expect_value("READY after the gap's bin", ready_bits(value), 4'h7);

  run_until(param("freeze_read_at"));
  apb_read(INST_STATE, value);
  expect_value("RESTART_PENDING at the end of the freeze", pending_bits(value), 4'h9);
  apb_read(STATUS, value);
  expect_value("FROZEN after the last frozen pass", value[StatusFrozen], 0);

  run_until(param("warming_read_at"));
  apb_read(INST_STATE, value);
  expect_value("RESTART_PENDING after the first pass out of the freeze", pending_bits(value), 4'h0);
  expect_value("WARMING after the first pass out of the freeze", warming_bits(value), 4'h9);
  expect_value("READY after the first pass out of the freeze", ready_bits(value), 4'h6);
  apb_read(TESTS, value);

  while (cycle < param("end") - 2000) begin
    run_until(cycle + 4 * 4096 < param("end") - 2000 ? cycle + 4 * 4096 : param("end") - 2000);
    read_status_registers();
  end
endtask
