// Background alone on the reset settings with short bins: no trigger in over 3,000 bins. Then a
// probe that passes every level-9 test shows B of a level-9 window in the record.

task automatic test_burst_quiet();
  logic [31:0] value;
  longint unsigned start;

  power_on();
  configure();
  enable_at(param("enable_at"));
  start = param("enable_at") + 1;
  while (cycle + param("read_every") < param("probe_commit_at") - 1000) begin
    run_until(cycle + param("read_every"));
    read_status_registers();
  end
  run_until(param("probe_commit_at") - 400);

  if (pulses.size() != 0) fail($sformatf("%0d trigger pulses on background alone", pulses.size()));
  apb_read(BIN_NUMBER, value);
  if (value < param("quiet_bins") - 2) fail($sformatf("BIN_NUMBER %0d after %0d bins", value, param("quiet_bins")));
  apb_read(INST_STATE, value);
  expect_value("INST_STATE READY after the quiet bins", ready_bits(value), 4'hf);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS after the quiet bins", value, 0);

  // the probe: one trigger, at the next level-9 step
  write_settings("probe_");
  commit_at(param("probe_commit_at"));
  run_until(param("probe_result") + 10);
  if (pulses.size() != 1 || pulses[$].cycle != param("probe_result") || pulses[$].value.level != 9) begin
    fail($sformatf("no level-9 trigger in cycle %0d", param("probe_result")));
  end
  read_record();
  apb_read(REC_BIN, value);
  expect_value("REC_BIN of the probe", value, param("probe_bin"));
  run_until(param("end") - 1000);
endtask
