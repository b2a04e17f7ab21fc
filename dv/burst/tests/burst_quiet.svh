// Background alone on the reset settings with short bins: no trigger in over 3,000 bins

task automatic test_burst_quiet();
  logic [31:0] value;
  longint unsigned start;

  power_on();
  configure();
  enable_at(param("enable_at"));
  start = param("enable_at") + 1;
  while (cycle + param("read_every") < param("end") - 2000) begin
    run_until(cycle + param("read_every"));
    read_status_registers();
  end
  run_until(param("end") - 1000);

  if (pulses.size() != 0) fail($sformatf("%0d trigger pulses on background alone", pulses.size()));
  apb_read(BIN_NUMBER, value);
  if (value < param("bins") - 2) fail($sformatf("BIN_NUMBER %0d after %0d bins", value, param("bins")));
  apb_read(INST_STATE, value);
  expect_value("INST_STATE READY at the end", ready_bits(value), 4'hf);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS at the end", value, 0);
endtask
