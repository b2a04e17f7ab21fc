// FORCE on four capture channels, two of them on slot 1 of lanes 0 and 1, RAW
// tap, noise only, once on an even and once on an odd reference. Then ARM and
// FORCE in one write with PRE 0, accepted on an even reference and missed on
// an odd one.

task automatic test_snap_force_raw();
  int captures[NumCaptures];
  waveform_t waves[$];
  longint unsigned first_write;
  longint unsigned even_write;
  logic [31:0] value;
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

  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SNAP_READY after two records", value[IrqSnapReady], 1'b1);
  apb_write(IRQ_STATUS, 32'h1 << IrqSnapReady);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SNAP_READY cleared", value[IrqSnapReady], 1'b0);

  // The reference of the first FORCE was odd when its record started on an
  // odd ring count (PRE 100 is even), which places the even periods.
  waveforms_of(waves);
  apb_write(SNAP_PRE, 0);
  commit_and_wait();
  even_write = first_write + 4 * (2 * (pre + length) + 801);
  if (waves.size() > 0 && !odd_start(waves[0], pre)) even_write += 4;
  apb_write_done_at(CMD, SNAP_ARM | SNAP_FORCE, even_write);
  wait_waveforms(3 * NumCaptures, 20_000, "ARM and FORCE in one write on an even reference");
  apb_write_done_at(CMD, SNAP_ARM | SNAP_FORCE, even_write + 4 * (length + 301));
  wait_cycles(4 * (length + 100));
  apb_read(SNAP_CAPTURES, value);
  expect_count("SNAP_CAPTURES", value, 3);
  apb_read(SNAP_MISSED, value);
  expect_count("SNAP_MISSED after ARM and FORCE on an odd reference", value, 1);

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 3 * NumCaptures);
  for (int index = 2 * NumCaptures; index < waves.size(); index++) begin
    expect_count($sformatf("PRE used of packet %0d", index), waves[index].pre_used, 0);
  end
  while (waves.size() > 2 * NumCaptures) void'(waves.pop_back());
  foreach (waves[index]) begin
    expect_waveform($sformatf("packet %0d", index), waves[index], 1, TapRaw, index % NumCaptures,
                    captures[index%NumCaptures], length, pre);
    expect_status_bits($sformatf("packet %0d", index), waves[index], 7'h0, 7'h7f);
  end
  if (waves.size() == 2 * NumCaptures && odd_start(waves[0], pre) == odd_start(waves[NumCaptures], pre)) begin
    fail("both records start on references of the same parity");
  end
endtask
