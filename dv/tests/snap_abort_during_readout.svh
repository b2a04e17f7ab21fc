// ABORT and then ARM while packet 0 of a 1,024-sample record is on the stream
// and the sink stalls for 100 us. Packet 0 completes, the other three packets
// never go out, and the unit rearms only after packet 0's last word. Then an
// ABORT drops a record that fills and an ARM one that is ready with none of
// its packets on the stream.

task automatic test_snap_abort_during_readout();
  int captures[NumCaptures];
  waveform_t waves[$];
  longint unsigned stall_start;
  logic [31:0] status;

  captures = '{2, 9, 12, 2};
  snap_bring_up();
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapSingle, TapShaped, 16'h0, 1, 256, 1024);
  commit_and_wait();
  snap_arm();
  wait_sample(param("force_at"));
  snap_force();

  // stall the sink inside packet 0
  while (!(u_sink.words.size() >= param("stall_word") && is_wave_packet(u_sink.words[0]))) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  sink_never_ready();
  stall_start = cycle;
  set_stall_limit(param("stall_cycles") + 20_000);
  wait_cycles(1000);
  snap_abort();
  apb_read(STATUS, status);
  expect_flag("SNAP_SENDING while packet 0 waits", status[StatusSnapSending], 1'b1);
  wait_cycles(1000);
  snap_arm();
  while (cycle < stall_start + param("stall_cycles")) wait_cycles(1024);
  sink_always_ready();
  wait_cycles(2000);

  // the next FORCE makes a whole record again
  wait_sample(param("second_force_at"));
  snap_force();
  wait_waveforms(5, 20_000, "record after the abort");
  wait_cycles(2000);

  // an ABORT while record 2 fills, and an ARM while record 3 waits behind a
  // PPS packet that the stalled sink holds
  snap_arm();
  wait_cycles(4 * 300);
  snap_force();
  wait_cycles(4 * 100);
  snap_abort();
  wait_cycles(4 * 300);
  sink_never_ready();
  pps_pulse(8);
  wait_cycles(64);
  snap_force();
  wait_status(StatusSnapSending, 1'b1, 4 * 1200);
  snap_arm();
  wait_cycles(200);
  sink_always_ready();
  wait_cycles(4 * 1500);

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 5);
  apb_read(SNAP_CAPTURES, status);
  expect_count("SNAP_CAPTURES", status, 4);
  if (waves.size() == 5) begin
    expect_count("sequence of the packet in flight", waves[0].number, 0);
    expect_count("capture channel of the packet in flight", waves[0].capture, 0);
    expect_count("words of the packet in flight", waves[0].samples.size(), 1024);
    foreach (waves[index]) begin
      if (index == 0) continue;
      expect_count($sformatf("sequence of packet %0d", index), waves[index].number, 1);
      expect_count($sformatf("capture channel of packet %0d", index), waves[index].capture,
                   index - 1);
    end
  end
endtask
