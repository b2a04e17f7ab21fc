// FIXED thresholds under the pedestal hold a channel open, and a corrected
// commit must still land within the commit time-out

localparam longint CommitTimeoutSamples = 131_072;

task automatic test_commit_stuck_channel();
  event_t found[$];
  logic [31:0] pending;
  logic [31:0] irq_status;
  longint fixed_at;

  bring_up();
  apb_write(CH_THR(2), thr(500, 600));
  apb_write(CH_MODE(2), FIXED);
  commit_and_wait();
  start_acquisition();

  // the corrected set, committed while channel 2 never goes idle
  wait_sample(param("stuck_from"));
  apb_write(CH_THR(2), thr(40, 64));
  apb_write(CH_MODE(2), BASELINE_SUB);
  apb_write(COMMIT, 1);
  fixed_at = longint'(cycle) / 4;
  apb_write(IRQ_STATUS, 32'hff);

  wait_sample(fixed_at + CommitTimeoutSamples - 64);
  apb_read(COMMIT_PENDING, pending);
  if (pending[15:0] != 16'h0004) begin
    fail($sformatf(
         "COMMIT_PENDING %04h before the time-out, expected channel 2 alone", pending[15:0]));
  end
  wait_sample(fixed_at + CommitTimeoutSamples + 64);
  apb_read(COMMIT_PENDING, pending);
  expect_count("COMMIT_PENDING after the time-out", pending[15:0], 0);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);
  expect_flag("IRQ_STATUS.COMMIT_DONE", irq_status[IrqCommitDone], 1'b1);

  // the probe pulse is a normal event again
  wait_sample(param("probe") + 1000);
  wait_stream_idle(64, 100_000);
  events_of(2, found);
  if (found.size() == 0) begin
    fail("no event on channel 2 after the forced commit");
  end else begin
    expect_count("probe event class", event_class_of(found[$].header), CLASS_NORMAL);
    if (found[$].last_cycle < 4 * param("probe")) fail("the last event is not the probe pulse");
  end
endtask
