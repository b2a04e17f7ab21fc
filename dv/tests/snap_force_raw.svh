// FORCE on four capture channels, two of them on slot 1 of lanes 0 and 1, RAW
// tap, noise only, once on an even and once on an odd reference. Then ARM and
// FORCE in one write with PRE 0, accepted on an even reference and missed on
// an odd one. Last, with SNAP_CTRL.BURST set and CTRL.BURST_EN clear, a burst
// pulse decided in the FORCE's period is missed behind it, and a burst pulse
// alone makes a record.

task automatic test_snap_force_raw();
  int captures[NumCaptures];
  waveform_t waves[$];
  longint unsigned first_write;
  longint unsigned even_write;
  longint unsigned force_done;
  longint unsigned burst_edge;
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

  // The FORCE completes two cycles before a period start, so its reference is
  // that period, and the burst pulse in the cycle after the write lies in the
  // period before, decided in the same period as the FORCE.
  apb_write(SNAP_CTRL, snap_ctrl(SnapSingle, TapRaw, 1'b1));
  apb_write(SNAP_PRE, pre);
  commit_and_wait();
  snap_arm();
  wait_cycles(4 * (pre + 20));
  force_done = ((cycle + 400) & ~longint'(3)) + 2;
  fork
    apb_write_done_at(CMD, SNAP_FORCE, force_done);
    begin
      while (cycle + 1 < force_done) @(posedge clk);
      burst_pulses(1, 8'h5A, 4'h3, 2'h1, 4'h6, burst_edge);
    end
  join
  expect_count("edge of the burst pulse", burst_edge, force_done + 1);
  wait_waveforms(4 * NumCaptures, 20_000, "FORCE beside a burst pulse");
  snap_arm();
  wait_cycles(4 * (pre + 20));
  burst_pulses(1, 8'hA5, 4'h2, 2'h0, 4'h9, burst_edge);
  wait_waveforms(5 * NumCaptures, 20_000, "burst pulse alone");
  apb_read(SNAP_MISSED, value);
  expect_count("SNAP_MISSED after the burst pulse behind a FORCE", value, 2);
  apb_read(BURST_COUNT, value);
  expect_count("BURST_COUNT", value, 2);

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 5 * NumCaptures);
  for (int index = 2 * NumCaptures; index < 3 * NumCaptures && index < waves.size(); index++) begin
    expect_count($sformatf("PRE used of packet %0d", index), waves[index].pre_used, 0);
  end
  for (int index = 3 * NumCaptures; index < waves.size(); index++) begin
    expect_count($sformatf("source of packet %0d", index), waves[index].source,
                 index < 4 * NumCaptures ? 1 : 2);
    if (index >= 4 * NumCaptures) expect_count("burst NUMBER", waves[index].burst_number, 'hA5);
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
