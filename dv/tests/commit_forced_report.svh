// A commit forced on a channel that never goes idle, with an event open at the
// time-out

localparam int ForcedChannel = 2;

task automatic test_commit_forced_report();
  event_t found[$];
  logic [31:0] irq_status;
  int forced_index;
  longint committed;

  bring_up();
  apb_write(CH_MODE(ForcedChannel), FIXED);
  apb_write(CH_THR(ForcedChannel), thr(1400, 1600));
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(12, 200));
  apb_write(NORMAL_DEADTIME, 2000);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("commit_at"));
  apb_write(NORMAL_DEADTIME, 16);
  apb_write(ENERGY, energy(40, 8, 4));
  apb_write(COMMIT, 1);
  committed = longint'(cycle) / 4;
  apb_write(IRQ_STATUS, 32'hff);

  wait_sample(committed + CommitTimeoutSamples + 64);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);

  wait_sample(param("train_end") + 2000);
  wait_stream_idle(64, 100_000);

  // Before the time-out every pulse is ULTRAWIDE against a dead time of 2000
  // and measured with an energy shift of 6 (about 11000). The forced event is
  // about 1700 samples long, so only the new dead time of 16 makes it
  // ULTRAWIDE, and an energy shift of 4 gives about 45000.
  events_of(ForcedChannel, found);
  forced_index = -1;
  foreach (found[index]) begin
    if (event_forced(found[index].header)) begin
      if (forced_index >= 0) fail("more than one FORCED event");
      forced_index = index;
    end
  end
  if (forced_index < 0) begin
    fail("no FORCED event on channel 2");
  end else begin
    expect_count("forced event class", event_class_of(found[forced_index].header), CLASS_ULTRAWIDE);
    if (compressed_energy(event_payload(found[forced_index].header)) < 30000) begin
      fail($sformatf(
           "forced event energy %0d, expected ENERGY_SHIFT 4 (about 45000)",
           compressed_energy(
               event_payload(found[forced_index].header)
           )
           ));
    end
    if (forced_index > 0 && compressed_energy(event_payload(found[forced_index-1].header)) > 20000)
      fail("the event before the time-out does not use ENERGY_SHIFT 6");
  end
endtask
