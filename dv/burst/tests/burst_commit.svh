// Commits of settings that restart every history and of settings that do not, two commits before one
// boundary, and a commit still pending when the block is disabled

task automatic test_burst_commit();
  logic [31:0] value;
  string prefix;

  power_on();
  configure();
  enable_at(param("enable_at"));
  for (int step = 0; step < param("steps"); step++) begin
    prefix = $sformatf("step%0d_", step);
    run_until(param({prefix, "commit_at"}) - 200);
    write_settings(prefix);
    commit_at(param({prefix, "commit_at"}));
    apb_read(STATUS, value);
    expect_value("COMMIT_PENDING after the COMMIT", value[StatusCommitPending], 1);
    run_until(param({prefix, "read_at"}));
    apb_read(INST_STATE, value);
    if (param({prefix, "restarts"}) != 0) begin
      expect_value($sformatf("WARMING after the restarting commit of step %0d", step), warming_bits(value),
                   4'hf);
      expect_value($sformatf("READY after the restarting commit of step %0d", step), ready_bits(value), 0);
    end else begin
      expect_value($sformatf("READY after the commit of step %0d", step), ready_bits(value), 4'hf);
    end
    read_status_registers();
    read_record();
  end

  // two commits before one boundary: the second set replaces the first and restarts
  run_until(param("double_first_at") - 100);
  apb_write(HOLDOFF, param("double_holdoff"));
  commit_at(param("double_first_at"));
  run_until(param("double_second_at") - 20);
  apb_write(COUNTING, param("double_counting"));
  commit_at(param("double_second_at"));
  run_until(param("double_read_at"));
  apb_read(INST_STATE, value);
  expect_value("WARMING after the second of two commits", warming_bits(value), 4'hf);
  read_all();

  // a set still pending when ENABLE is cleared becomes active at once
  run_until(param("disable_commit_at") - 100);
  apb_write(BIN_CYCLES, param("disable_bin_cycles"));
  commit_at(param("disable_commit_at"));
  disable_at(param("disable_at"));
  apb_read(STATUS, value);
  expect_value("STATUS after the disable", value, 0);
  read_all();
  enable_at(param("reenable_at"));
  while (cycle < param("end") - 2000) begin
    run_until(cycle + 8 * 6000 < param("end") - 2000 ? cycle + 8 * 6000 : param("end") - 2000);
    read_status_registers();
  end
endtask
