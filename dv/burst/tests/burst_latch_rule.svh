// A COMMIT with LATCH below an enabled level is refused with PSLVERR and leaves the active and pending sets

task automatic test_burst_latch_rule();
  logic [31:0] value;
  logic slverr;
  int count_before;

  power_on();
  configure();
  enable_at(param("enable_at"));

  // LATCH 4 under level 5, with thresholds that would stop every trigger
  run_until(param("refused_commit_at") - 200);
  write_settings("refused_");
  wait_edge(param("refused_commit_at") - 4);
  apb_write_status(COMMIT, 32'h1, 4'hf, slverr);
  expect_value("PSLVERR on the COMMIT with LATCH 4 under level 5", slverr, 1);
  apb_read(STATUS, value);
  expect_value("COMMIT_PENDING after the refused COMMIT", value[StatusCommitPending], 0);
  apb_read(AVERAGE, value);
  expect_value("AVERAGE keeps the shadow value", value, average_value(3, 4));

  // the old thresholds still fire on the first burst
  count_before = pulses.size();
  run_until(param("enable_at") + (param("first_burst") + 3) * 4096 + 2000);
  if (pulses.size() == count_before) fail("no trigger after the refused COMMIT: its thresholds took effect");

  // a valid set is pending when a refused COMMIT comes before the same boundary
  run_until(param("pending_commit_at") - 200);
  write_settings("pending_");
  commit_at(param("pending_commit_at"));
  run_until(param("late_commit_at") - 100);
  write_settings("late_");
  wait_edge(param("late_commit_at") - 4);
  apb_write_status(COMMIT, 32'h1, 4'hf, slverr);
  expect_value("PSLVERR on the COMMIT with levels above LATCH 5", slverr, 1);
  apb_read(STATUS, value);
  expect_value("COMMIT_PENDING kept by the refused COMMIT", value[StatusCommitPending], 1);
  run_until(param("pending_boundary") + 8);
  apb_read(STATUS, value);
  expect_value("COMMIT_PENDING after the boundary", value[StatusCommitPending], 0);

  // LATCH equal to the highest enabled level is accepted
  apb_write(TESTS, tests_value(10'h03f, 4'hf, 4'hf, 2));
  apb_write_status(COMMIT, 32'h1, 4'hf, slverr);
  expect_value("PSLVERR on the COMMIT with LATCH 5 and level 5", slverr, 0);

  run_until(param("end") - 1000);
  if (pulses.size() < count_before + 2) fail("no trigger on the second burst");
endtask
