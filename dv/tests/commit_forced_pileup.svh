// Square-pulse trains that keep every channel busy through a commit time-out,
// with the last event of each train awaiting its report at the forced apply

task automatic run_forced_trains();
  event_t found[$];
  logic [31:0] irq_status;
  logic [31:0] live;
  int forced;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1400, 1600));
    apb_write(CH_SHAPE(channel), shape(8, 8, 0));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(12, 20));
  apb_write(NORMAL_DEADTIME, 250);
  apb_write(ENERGY, energy(200, 100, 6));
  commit_and_wait();
  start_acquisition();

  // Only NORMAL_DEADTIME changes, so the pile-up window and the energy of
  // the forced reports keep the set they opened with.
  apb_write(NORMAL_DEADTIME, 240);
  wait_sample(param("commit_at"));
  apb_write(COMMIT, 1);
  apb_write(IRQ_STATUS, 32'hff);

  wait_sample(param("forced_at") + 400);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);
  expect_flag("IRQ_STATUS.COMMIT_DONE", irq_status[IrqCommitDone], 1'b1);
  wait_stream_idle(64, 100_000);

  // The check against the model places each second edge against the apply
  // sample. Here the forced report must be the last event of every channel.
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    forced = 0;
    foreach (found[index]) if (event_forced(found[index].header)) forced++;
    expect_count($sformatf("FORCED events on channel %0d", channel), forced, 1);
    if (found.size() == 0 || !event_forced(found[found.size()-1].header)) begin
      fail($sformatf("the last event of channel %0d is not the forced one", channel));
    end
  end

  // LIVE holds still once acquisition stops, so the check compares it exactly
  stop_acquisition();
  wait_status(StatusStopped, 1'b1, 100_000);
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_read(LIVE(channel), live);
  end
  read_all_groups();
endtask

task automatic test_commit_forced_pileup();
  run_forced_trains();
endtask
