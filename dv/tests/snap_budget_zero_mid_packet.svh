// WAVE_BUDGET lowered to 0 while packet 0 of a record is on the stream. The
// packet completes at one word a cycle, packet 1 goes on the credits in hand,
// packets 2 and 3 wait whole for credits, and a PPS packet still goes out past
// them.

task automatic test_snap_budget_zero_mid_packet();
  int captures[NumCaptures];
  waveform_t waves[$];
  int pps[$];

  captures = '{1, 6, 1, 6};
  snap_bring_up();
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapSingle, TapFast, 16'h0, 1, 128, 1024);
  // A credit every ten cycles. The counter is full (1,024) long before the
  // FORCE, and holds 507 after packet 0 is paid, plus what packet 0's 517
  // cycles bring at the old budget, which acts until the packet ends.
  apb_write(WAVE_BUDGET, 450);
  commit_and_wait();
  snap_arm();
  wait_sample(param("first"));
  snap_force();

  while (!(u_sink.words.size() >= 100 && is_wave_packet(u_sink.words[0]))) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  apb_write(WAVE_BUDGET, 0);
  apb_write(COMMIT, 1);
  wait_waveforms(2, 2_000, "packets 0 and 1");
  wait_cycles(2_000);
  pps_pulse(8);
  wait_cycles(20_000);
  packets_of_type(PACKET_PPS, pps);
  expect_count("PPS packets behind the waiting waveform packets", pps.size(), 1);
  waveforms_of(waves);
  expect_count("waveform packets with WAVE_BUDGET 0", waves.size(), 2);
  if (waves.size() > 0) begin
    expect_count("cycles of packet 0 with the sink always ready",
                 waves[0].last_cycle - waves[0].first_cycle, 516);
  end

  // the budget back releases the two others
  apb_write(WAVE_BUDGET, 4500);
  apb_write(COMMIT, 1);
  wait_waveforms(4, 20_000, "the rest of the record");
  wait_commit_done(20_000);
  waveforms_of(waves);
  foreach (waves[index]) begin
    expect_waveform($sformatf("packet %0d", index), waves[index], 1, TapFast, index,
                    captures[index], 1024, 128);
  end
endtask
