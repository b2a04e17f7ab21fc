// A commit forced on channels that never go idle, each with an event awaiting
// its report at the time-out: open, closed before its flat-top sample, and
// closed after it

localparam int ForcedEnergyChannels[3] = '{2, 6, 10};

task automatic test_commit_forced_report_energy();
  event_t found[$];
  logic [31:0] irq_status;
  int forced;

  bring_up();
  foreach (ForcedEnergyChannels[index]) begin
    apb_write(CH_MODE(ForcedEnergyChannels[index]), FIXED);
    apb_write(CH_THR(ForcedEnergyChannels[index]), thr(1400, 1600));
    apb_write(CH_SHAPE(ForcedEnergyChannels[index]), shape(128, 128, 0));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(12, 20));
  apb_write(NORMAL_DEADTIME, 400);
  apb_write(ENERGY, energy(200, 255, 6));
  commit_and_wait();
  start_acquisition();

  // The new set classifies and scales the forced reports (channel 10's
  // becomes ULTRAWIDE, the others stay NORMAL and show their energy in
  // full), and its PEAK_DELAY of 300 points at channel 10's apply sample,
  // which must not move that event's flat-top sample.
  wait_sample(param("commit_at"));
  apb_write(NORMAL_DEADTIME, 100);
  apb_write(ENERGY, energy(300, 255, 8));
  apb_write(COMMIT, 1);
  apb_write(IRQ_STATUS, 32'hff);

  wait_sample(param("forced_at") + 400);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);
  expect_flag("IRQ_STATUS.COMMIT_DONE", irq_status[IrqCommitDone], 1'b1);
  wait_stream_idle(64, 100_000);

  // one FORCED event on each channel, its last, checked against the model
  foreach (ForcedEnergyChannels[index]) begin
    events_of(ForcedEnergyChannels[index], found);
    forced = 0;
    foreach (found[event_index]) if (event_forced(found[event_index].header)) forced++;
    expect_count($sformatf("FORCED events on channel %0d", ForcedEnergyChannels[index]), forced, 1);
    if (found.size() == 0 || !event_forced(found[found.size()-1].header)) begin
      fail($sformatf(
           "the last event of channel %0d is not the forced one", ForcedEnergyChannels[index]));
    end
  end
  read_all_groups();
endtask
