// An empty first bin after enable, and after a live gap, starts no trigger

task automatic test_burst_warmup();
  logic [31:0] value;

  power_on();
  configure();
  enable_at(param("enable_at"));
  while (cycle < param("end") - 2000) begin
    run_until(cycle + 32 * 4096 < param("end") - 2000 ? cycle + 32 * 4096 : param("end") - 2000);
    read_status_registers();
  end
  if (pulses.size() != 0) fail($sformatf("%0d trigger pulses after an empty first bin", pulses.size()));
  apb_read(INST_STATE, value);
  expect_value("INST_STATE READY at the end", ready_bits(value), 4'hf);
endtask
