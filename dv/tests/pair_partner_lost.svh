// Every way the specification puts the second report of a matched pulse at
// risk: ACQ_EN cleared, REALIGN, a restart by COMMIT, the commit time-out and
// a reset

localparam int TrainHigh = 2;
localparam int TrainLow = 3;

task automatic pair_lost_configure();
  apb_write(SAT_HOLDOFF, 1500);
  apb_write(QUAL, qual(12, 200));
  apb_write(VETO, veto(1000, 1'b0));
  apb_write(CH_MODE(TrainHigh), FIXED);
  apb_write(CH_MODE(TrainLow), FIXED);
  apb_write(CH_THR(TrainHigh), thr(1400, 1600));
  apb_write(CH_THR(TrainLow), thr(1400, 1600));
  apb_write(PAIR(0), pair(4, 5));
  apb_write(PAIR(1), pair(8, 9));
  apb_write(PAIR(2), pair(12, 13));
  apb_write(PAIR(3), pair(TrainHigh, TrainLow));
  apb_write(PAIR_WINDOW, 15);
  commit_and_wait();
  start_acquisition();
endtask

task automatic test_pair_partner_lost();
  event_t found[$];
  logic [31:0] irq_status;
  int forced;

  pair_bring_up();
  pair_lost_configure();

  // A: ACQ_EN cleared after the low gain's report with the high gain open,
  // then cleared again between the two opens of the next pulse
  wait_sample(param("case_a") + 1200);
  stop_acquisition();
  wait_sample(param("case_a") + 2800);
  start_acquisition();
  wait_sample(param("case_a") + 3003);
  stop_acquisition();
  wait_sample(param("case_a") + 3100);
  start_acquisition();

  // B: REALIGN with the high gain open
  wait_sample(param("case_b") + 1300);
  apb_write(CMD, REALIGN);

  // C: a new trim restarts both channels, the low gain at once and the high
  // gain after its report
  wait_sample(param("case_c") + 1200);
  apb_write(CH_TRIM(12), 32'd5);
  apb_write(CH_TRIM(13), 32'd5);
  apb_write(COMMIT, 1);
  wait_sample(param("case_c") + 2800);
  wait_commit_done(20_000);

  // each channel alone after the restart
  wait_sample(param("case_c") + 6200);
  wait_stream_idle(64, 100_000);
  expect_paired("A, ACQ_EN", 4, 0, 0, 0, 1);
  expect_paired("A, ACQ_EN", 5, 2, 1, 1, 0);
  expect_paired("B, REALIGN", 8, 0, 0, 0, 1);
  expect_paired("B, REALIGN", 9, 1, 1, 1, 0);
  expect_paired("C, restart", 12, 1, 0, 0, 1);
  expect_paired("C, restart", 13, 2, 1, 1, 0);

  // D: the time-out forces the pending set onto the pair that never goes
  // idle, while both events of a matched pulse await their reports
  wait_sample(param("commit_d"));
  apb_write(CH_THR(TrainHigh), thr(1410, 1600));
  apb_write(CH_THR(TrainLow), thr(1410, 1600));
  apb_write(COMMIT, 1);
  apb_write(IRQ_STATUS, 32'hff);
  wait_sample(param("train_end") + 1500);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);
  wait_stream_idle(64, 100_000);
  events_of(TrainHigh, found);
  forced = 0;
  foreach (found[index]) forced += int'(event_forced(found[index].header));
  expect_count("D, FORCED events of the kept high gain", forced, 1);
  events_of(TrainLow, found);
  expect_count("D, events of the absorbed low gain", found.size(), 0);

  // E: reset with the high gain open after its low gain went out, then each
  // channel alone and one matched pulse
  wait_sample(param("case_e") + 1300);
  pair_bring_up();
  pair_lost_configure();
  wait_sample(param("after_e") + 5500);
  wait_stream_idle(64, 100_000);
  expect_paired("E, after the reset", 4, 2, 1, 0, 0);
  expect_paired("E, after the reset", 5, 1, 0, 0, 1);
endtask
