// Two armings a few cycles apart in CONTINUOUS mode. SNAP_ARM with SNAP_FORCE
// arms with fill start r, the FORCE's own period, and a SNAP_ABORT or SNAP_ARM
// completes from M(r) - 1 to M(r) + 2, so it arms from the cycle of that fill
// start to M(r) + 3 with fill start r + 1. Period r sees the first arming
// only, so the FORCE, whose record would start 16 or 17 samples before r, is
// missed. A later FORCE makes a record that shows the sequence number.

task automatic test_snap_arm_twice();
  waveform_t waves[$];
  logic [31:0] value;
  longint unsigned start;
  longint unsigned second;
  int rounds;
  int pre;
  int length;

  rounds = int'(param("rounds"));
  pre = int'(param("pre"));
  length = int'(param("length"));
  snap_bring_up();
  snap_capture_set(0, 5, 1'b1);
  snap_configure(SnapContinuous, TapRaw, 16'h0, 1, pre, length);
  commit_and_wait();
  snap_arm();

  // Each round follows a CONTINUOUS rearm a few hundred samples before, which
  // a first record sets up for round 0 too.
  wait_sample(param("round_0") - 300);
  snap_force();
  wait_waveforms(1, 20_000, "first record");

  for (int index = 0; index < rounds; index++) begin
    start = 4 * param($sformatf("round_%0d", index));
    second = start + param($sformatf("offset_%0d", index));
    apb_write_done_at(CMD, SNAP_ARM | SNAP_FORCE, start - 5);

    // A write called on the edge after another completes takes four edges,
    // one fewer than a timed write, which the offset of -1 needs.
    repeat (second - apb_last_cycle - 4) @(posedge clk);
    apb_write(CMD, param($sformatf("abort_%0d", index)) ? SNAP_ABORT : SNAP_ARM);
    expect_count($sformatf("completion of the second command of round %0d", index), apb_last_cycle,
                 second);

    wait_cycles(4 * (pre + 40));
    snap_force();
    wait_waveforms(index + 2, 20_000, $sformatf("record after round %0d", index));
    wait_cycles(64);
    apb_read(SNAP_MISSED, value);
    expect_count($sformatf("SNAP_MISSED after round %0d", index), value, index + 1);
    apb_read(SNAP_CAPTURES, value);
    expect_count($sformatf("SNAP_CAPTURES after round %0d", index), value, index + 2);
  end

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), rounds + 1);
  foreach (waves[index]) begin
    expect_waveform($sformatf("record %0d", index), waves[index], 1, TapRaw, 0, 5, length, pre);
    expect_count($sformatf("sequence number of record %0d", index), waves[index].number, index);
  end
endtask
