// PAIR and PAIR_WINDOW committed while a match is open and between the two
// qualifications of a pulse

// Write the COMMIT a few samples after the first qualification of a case
task automatic pair_commit_between(input longint low_open);
  wait_sample(low_open + 19);
  apb_write(COMMIT, 1);
endtask

task automatic test_pair_commit_mid_pulse();
  pair_bring_up();
  apb_write(SAT_HOLDOFF, 1000);
  apb_write(PAIR(0), pair(4, 5));
  apb_write(PAIR(1), pair(8, 9));
  apb_write(PAIR(2), {23'h0, 1'b0, 4'd13, 4'd12});
  apb_write(PAIR(3), pair(0, 1));
  apb_write(PAIR_WINDOW, 15);
  commit_and_wait();
  start_acquisition();

  // A: disable the pair and narrow the window while the high gain is open
  wait_sample(param("commit_a"));
  apb_write(PAIR(0), {23'h0, 1'b0, 4'd5, 4'd4});
  apb_write(PAIR_WINDOW, 0);
  apb_write(COMMIT, 1);
  wait_sample(param("case_b") - 500);
  wait_commit_done(20_000);
  apb_write(PAIR_WINDOW, 15);
  commit_and_wait();

  // B: pair 1 disabled between the qualifications
  apb_write(PAIR(1), {23'h0, 1'b0, 4'd9, 4'd8});
  pair_commit_between(param("case_b"));
  wait_sample(param("case_c") - 500);
  wait_commit_done(20_000);

  // C: pair 2 enabled between the qualifications
  apb_write(PAIR(2), pair(12, 13));
  pair_commit_between(param("case_c"));
  wait_sample(param("case_d") - 500);
  wait_commit_done(20_000);
  apb_write(PAIR_WINDOW, 4);
  commit_and_wait();

  // D: the window widened from 4 to 15 between qualifications 10 samples apart
  apb_write(PAIR_WINDOW, 15);
  pair_commit_between(param("case_d"));

  // E: both channels of an open match paired anew while the high gain is open
  wait_sample(param("case_e") - 500);
  wait_commit_done(20_000);
  apb_write(PAIR(0), pair(4, 5));
  commit_and_wait();
  wait_sample(param("case_e") + 300);
  apb_write(PAIR(0), pair(4, 6));
  apb_write(PAIR(1), pair(7, 5));
  apb_write(COMMIT, 1);
  wait_sample(param("case_e") + 3000);
  wait_commit_done(20_000);
  wait_stream_idle(64, 100_000);

  // F: the disabling COMMIT one cycle later each round, around the cycle
  // M(q) + 22 of the high gain's qualification (sample first + 19)
  apb_write(PAIR(4), pair(14, 10));
  commit_and_wait();
  for (int round_index = 0; round_index < param("rounds_f"); round_index++) begin
    longint start;
    start = param("case_f") + round_index * param("spacing_f");
    apb_write(PAIR(4), {23'h0, 1'b0, 4'd10, 4'd14});
    wait_sample(start + 23);
    wait_cycles(round_index);
    apb_write(COMMIT, 1);
    wait_sample(start + 500);
    wait_commit_done(20_000);
    apb_write(PAIR(4), pair(14, 10));
    commit_and_wait();
  end
  wait_sample(param("case_f") + param("rounds_f") * param("spacing_f"));
  wait_stream_idle(64, 100_000);

  expect_paired("A and E, match across the commit", 4, 1, 1, 0, 2);
  expect_paired("A and E, match across the commit", 5, 3, 2, 2, 1);
  expect_paired("E, channel 5 paired anew", 7, 1, 1, 0, 0);
  expect_paired("E, channel 4 paired anew", 6, 0, 0, 0, 1);
  expect_paired("B, disabled between", 8, 1, 0, 0, 0);
  expect_paired("B, disabled between", 9, 1, 0, 0, 0);
  expect_paired("C, enabled between", 12, 1, 1, 0, 0);
  expect_paired("C, enabled between", 13, 0, 0, 0, 1);
  expect_paired("D, window widened between", 0, 1, 1, 0, 0);
  expect_paired("D, window widened between", 1, 0, 0, 0, 1);
endtask
