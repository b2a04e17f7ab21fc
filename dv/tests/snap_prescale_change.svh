// A new prescale for the decision in progress. A channel 1 open fills a
// record, a COMMIT adds channel 2 to the trigger mask with a new prescale,
// and a SNAP_ARM acts in one of the first three cycles of the decision period
// of channel 2's open. That decision takes the new mask and prescale, and
// the open is number 2 since the fill start: dropped by a prescale of 3,
// missed under 2 because the record is still filling.

task automatic test_snap_prescale_change();
  waveform_t waves[$];
  logic [31:0] value;
  longint opened;
  int rounds;
  int missed;

  rounds = int'(param("rounds"));
  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(QUAL, qual(3, 12));
  apb_write(FILTER, filter(0, 4, 16));
  snap_capture_set(0, 1, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0002, 1, 16, 200);
  commit_and_wait();
  start_acquisition();

  missed = 0;
  for (int index = 0; index < rounds; index++) begin
    opened = param($sformatf("open_%0d", index));
    wait_sample(opened - 150);
    apb_write(SNAP_TRIG_MASK, 32'h0002);
    apb_write(SNAP_PRESCALE, 1);
    apb_write(COMMIT, 1);
    snap_arm();

    // channel 1's open is decided in opened + 8, channel 2's in opened + 68
    wait_sample(opened + 20);
    apb_write(SNAP_TRIG_MASK, 32'h0006);
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("prescale_%0d", index))));
    apb_write(COMMIT, 1);
    apb_write_done_at(CMD, SNAP_ARM, 4 * (opened + 68) - 1 + param($sformatf("arm_%0d", index)));

    wait_sample(opened + 100);
    if (param($sformatf("prescale_%0d", index)) == 2) missed++;
    apb_read(SNAP_CAPTURES, value);
    expect_count($sformatf("SNAP_CAPTURES after round %0d", index), value, index + 1);
    apb_read(SNAP_MISSED, value);
    expect_count($sformatf("SNAP_MISSED after round %0d", index), value, missed);
  end

  // a last record shows the sequence number after the dropped ones
  wait_sample(param("last"));
  snap_force();
  wait_waveforms(1, 20_000, "record after the rounds");
  waveforms_of(waves);
  if (waves.size() == 1) expect_count("sequence number of the last record", waves[0].number, rounds);
endtask
