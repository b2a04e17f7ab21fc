// Events without a crossing: too small to arm, too slow for the delay, a
// saturating edge, invalid samples after the arming and a forced apply before
// the crossing

task automatic test_cfd_no_crossing();
  event_t found[$];
  logic [31:0] irq_status;
  int forced_channels[] = '{0, 1, 2, 3, 4, 5, 6, 7, 13, 14, 15};
  int untimed;
  int timed;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(CFD, cfd(15, 7, 20, 12000));
  apb_write(QUAL, qual(1, 1));
  apb_write(ENERGY, energy(1, 8, 6));
  apb_write(SAT_HOLDOFF, 32'(param("sat_holdoff")));
  commit_and_wait();

  // the forced channels are held open since before ACQ_EN by their steps
  wait_sample(param("commit_at"));
  apb_write(COMMIT, 1);
  apb_write(IRQ_STATUS, 32'hff);
  start_acquisition();

  wait_sample(param("forced") + 64);
  apb_read(IRQ_STATUS, irq_status);
  expect_flag("IRQ_STATUS.COMMIT_FORCED", irq_status[IrqCommitForced], 1'b1);
  wait_sample(param("end"));
  wait_stream_idle(64, 100_000);

  // small, cut, slow and saturating pulses carry NO_CFD
  for (int channel = 8; channel <= 11; channel++) begin
    events_of(channel, found);
    expect_count($sformatf("channel %0d events", channel), found.size(), channel == 10 ? 2 :
                 channel == 8 ? 5 : 3);
    foreach (found[index]) begin
      expect_flag($sformatf("channel %0d event %0d NO_CFD", channel, index),
                  event_no_cfd(found[index].header), 1'b1);
      expect_count($sformatf("channel %0d event %0d fraction", channel, index),
                   event_fraction(found[index].body), 0);
      if (channel == 10) begin
        expect_count("saturating event class", event_class_of(found[index].header),
                     CLASS_SATURATED);
      end
    end
  end

  // the square pulses on channel 12 are timed
  events_of(12, found);
  expect_count("channel 12 events", found.size(), 3);
  foreach (found[index]) begin
    expect_flag($sformatf("channel 12 event %0d NO_CFD", index), event_no_cfd(found[index].header),
                1'b0);
  end

  // One FORCED event on each forced channel. Those forced before the
  // crossing have NO_CFD, the later ones are timed.
  untimed = 0;
  timed = 0;
  foreach (forced_channels[index]) begin
    events_of(forced_channels[index], found);
    expect_count($sformatf("channel %0d events", forced_channels[index]), found.size(), 1);
    foreach (found[event_index]) begin
      expect_flag($sformatf("channel %0d FORCED", forced_channels[index]),
                  event_forced(found[event_index].header), 1'b1);
      if (event_no_cfd(found[event_index].header)) untimed++;
      else timed++;
    end
  end
  if (untimed == 0 || timed == 0) begin
    fail($sformatf("forced events: %0d without and %0d with a crossing, expected both", untimed,
                   timed));
  end
endtask
