// Commits of settings that restart every history and of settings that do not, two commits before one
// boundary and one in the cycle before it, a commit still pending when the block is disabled, and
// disables and an interrupt clear next to a result cycle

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

  // a COMMIT in the cycle before a boundary replaces the pending set, and neither acts there
  run_until(param("replace_first_at") - 100);
  apb_write(MIN_EXCESS, param("replace_min_excess"));
  commit_at(param("replace_first_at"));
  run_until(param("replace_second_at") - 20);
  apb_write(MIN_EXCESS, param("replace_min_excess_back"));
  apb_write(AVERAGE, param("replace_average"));
  commit_at(param("replace_second_at"));
  run_until(param("replace_boundary") + 20);
  apb_read(STATUS, value);
  expect_value("COMMIT_PENDING after the boundary the second COMMIT just missed", value[StatusCommitPending],
               1);
  run_until(param("replace_boundary") + 1024 + 200);
  apb_read(INST_STATE, value);
  expect_value("READY after the boundary the second COMMIT just missed", ready_bits(value), 4'hf);
  run_until(param("replace_next") + 1024 + 200);
  apb_read(INST_STATE, value);
  expect_value("WARMING after the next boundary", warming_bits(value), 4'hf);
  apb_read(MIN_EXCESS, value);

  // a set still pending when ENABLE is cleared becomes active at once
  run_until(param("disable_commit_at") - 100);
  apb_write(BIN_CYCLES, param("disable_bin_cycles"));
  commit_at(param("disable_commit_at"));
  disable_at(param("disable_at"));
  apb_read(STATUS, value);
  expect_value("STATUS after the disable", value, 0);
  read_all();
  enable_at(param("reenable_at"));

  // an interrupt event in the cycle of its clearing write stays set
  apb_write_at(param("clear_result") - 1, IRQ_STATUS, IrqTrigger);
  run_until(param("clear_result") + 10);
  expect_value("trigger pulse in the cycle after the clear", pulses[$].cycle, param("clear_result"));
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS.TRIGGER set in the cycle of its clear", value & IrqTrigger, IrqTrigger);
  read_record();

  // a disable that acts in the result cycle leaves the trigger
  disable_at(param("given_result") - 1);
  run_until(param("given_result") + 10);
  expect_value("trigger pulse in the cycle the disable acts", pulses[$].cycle, param("given_result"));
  read_all();
  enable_at(param("third_enable_at"));
  // no pass has run on the new histories yet
  apb_read(INST_STATE, value);
  expect_value("INST_STATE before the first result after an enable", value & 32'hfff, 0);
  read_status_registers();

  // a disable that acts the cycle before drops it, and its number is never used
  disable_at(param("dropped_result") - 2);
  run_until(param("dropped_result") + 10);
  if (pulses[$].cycle == param("dropped_result")) fail("trigger pulse after a disable acting before it");
  read_all();
  enable_at(param("fourth_enable_at"));
  run_until(param("fourth_result") + 10);
  if (pulses[$].cycle != param("fourth_result")) begin
    fail($sformatf("no trigger pulse in cycle %0d", param("fourth_result")));
  end else begin
    expect_value("number after a dropped trigger", pulses[$].value.number,
                 8'(pulses[pulses.size()-2].value.number + 1));
  end
  read_all();
  run_until(param("end") - 1000);
endtask
