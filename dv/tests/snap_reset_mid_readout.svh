// An instance reset while a waveform packet is on the stream, a write in the
// first cycle after it, and a whole record after the lanes lock again

task automatic test_snap_reset_mid_readout();
  int captures[NumCaptures];
  waveform_t waves[$];
  logic [31:0] value;
  logic slverr;

  captures = '{0, 5, 10, 15};
  snap_bring_up();
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapSingle, TapBaselineSub, 16'h0, 1, 100, 1024);
  commit_and_wait();
  snap_arm();
  wait_sample(param("first"));
  snap_force();
  while (!(u_sink.words.size() >= 200 && is_wave_packet(u_sink.words[0]))) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  reset_dut(8, 0);

  // a write in the first cycle after reset
  apb_write_status(SNAP_PRE, 32'h0000_01FF, 4'hf, 3'b000, slverr);
  expect_flag("PSLVERR on the first write after reset", slverr, 1'b0);
  if (apb_setup_cycle != last_reset_release + 1) begin
    fail($sformatf("setup phase at edge %0d, meant for %0d", apb_setup_cycle,
                   last_reset_release + 1));
  end
  apb_read(SNAP_PRE, value);
  expect_count("SNAP_PRE written in the first cycle after reset", value, 32'h1FF);
  apb_read(SNAP_CTRL, value);
  expect_count("SNAP_CTRL after reset", value, 0);
  apb_read(SNAP_CAPTURE(2), value);
  expect_count("SNAP_CAPTURE(2) after reset", value, 2);
  apb_read(STATUS, value);
  expect_count("STATUS snapshot bits after reset", value[9:7], 0);
  apb_read(SNAP_CAPTURES, value);
  expect_count("SNAP_CAPTURES after reset", value, 0);

  // a new fill after the reset gives a whole record
  wait_status(StatusLocked, 1'b1, 2_000);
  wait_status(StatusBufferReady, 1'b1, 6_000);
  set_all_thresholds(40, 64);
  foreach (captures[capture]) snap_capture_set(capture, captures[capture], 1'b1);
  snap_configure(SnapSingle, TapBaselineSub, 16'h0, 1, 100, 1024);
  commit_and_wait();
  start_acquisition();
  snap_arm();
  wait_sample(param("reset_at") + 4400);
  snap_force();
  wait_waveforms(4, 20_000, "record after the reset");
  waveforms_of(waves);
  expect_count("waveform packets after the reset", waves.size(), 4);
  foreach (waves[index]) begin
    expect_waveform($sformatf("packet %0d", index), waves[index], 1, TapBaselineSub, index,
                    captures[index], 1024, 100);
    expect_count($sformatf("sequence of packet %0d", index), waves[index].number, 0);
  end
endtask
