// Opens numbered past a new, smaller prescale. Each round arms with a
// prescale that drops every open of channel 1, commits a smaller one, and
// arms again in cycle M(D) + d of the next open's decision period D. That
// arming has its fill start at D + 1, so the open keeps its number since the
// first arming. For d from 0 to 2 it is judged with the new prescale, which
// keeps it, and the unit accepts it and drops the record at the new fill
// start. For d = 3 the old prescale drops it.

task automatic test_snap_prescale_numbering();
  waveform_t waves[$];
  logic [31:0] value;
  longint opened;
  int rounds;
  int arm;
  int captured;

  rounds = int'(param("rounds"));
  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(QUAL, qual(3, 12));
  apb_write(FILTER, filter(0, 4, 16));
  commit_and_wait();
  start_acquisition();
  snap_capture_set(0, 0, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0002, 1, 16, 200);

  captured = 0;
  for (int index = 0; index < rounds; index++) begin
    opened = param($sformatf("open_%0d", index));
    arm = int'(param($sformatf("arm_%0d", index)));

    // first arming, whose prescale drops every open before the last
    wait_sample(param($sformatf("first_%0d", index)) - 300);
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("before_%0d", index))));
    commit_checking_waits();
    snap_arm();

    // The arming waits for the real end of the COMMIT, which a prescale
    // change holds on the bus.
    wait_sample(opened - 300);
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("after_%0d", index))));
    commit_checking_waits();
    apb_write_done_at(CMD, SNAP_ARM, 4 * (opened + 8) - 1 + arm);

    // the open is accepted and its record dropped, or dropped by the prescale
    wait_cycles(400);
    if (arm <= 2) captured++;
    apb_read(SNAP_CAPTURES, value);
    expect_count($sformatf("SNAP_CAPTURES after round %0d (arming at M(D) + %0d)", index, arm), value,
                 captured);
    apb_read(SNAP_MISSED, value);
    expect_count($sformatf("SNAP_MISSED after round %0d (arming at M(D) + %0d)", index, arm), value,
                 0);
    snap_abort();
  end

  // no record went out, and a last one shows how many were accepted
  expect_count("waveform packets before the last FORCE", waveform_count(), 0);
  wait_sample(param("last"));
  snap_force();
  wait_waveforms(1, 20_000, "record after the rounds");
  waveforms_of(waves);
  if (waves.size() == 1) begin
    expect_waveform("last record", waves[0], 1, TapRaw, 0, 0, 200, 16);
    expect_count("sequence number of the last record", waves[0].number, captured);
  end
endtask
