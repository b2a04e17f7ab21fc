// FORCE on four capture channels, two of them on slot 1 of lanes 0 and 1, RAW
// tap, noise only, once on an even and once on an odd reference

task automatic test_snap_force_raw();
  int captures[NumCaptures];
  waveform_t waves[$];
  longint unsigned first_write;
  int pre;
  int length;

  captures = '{1, 5, 10, 15};
  pre = int'(param("pre"));
  length = int'(param("length"));
  snap_bring_up();
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0, 1, pre, length);
  commit_and_wait();

  // The second FORCE completes an odd number of sample periods after the
  // first, so its reference has the other parity on the ring count.
  wait_sample(param("force_at"));
  snap_arm();
  wait_cycles(4 * (pre + 20));
  snap_force();
  first_write = apb_last_cycle;
  wait_waveforms(NumCaptures, 20_000, "first record");
  snap_arm();
  wait_cycles(4 * (pre + 20));
  apb_write_done_at(CMD, SNAP_FORCE, first_write + 4 * (2 * (pre + length) + 401));
  wait_waveforms(2 * NumCaptures, 20_000, "second record");

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 2 * NumCaptures);
  foreach (waves[index]) begin
    expect_waveform($sformatf("packet %0d", index), waves[index], 1, TapRaw, index % NumCaptures,
                    captures[index%NumCaptures], length, pre);
    expect_status_bits($sformatf("packet %0d", index), waves[index], 7'h0, 7'h7f);
  end
  if (waves.size() == 2 * NumCaptures && odd_start(waves[0], pre) == odd_start(waves[NumCaptures], pre)) begin
    fail("both records start on references of the same parity");
  end
endtask
