// COMMITs of snapshot and lane settings while a record fills and while it is
// sent. The record keeps the settings it was armed with and flags SETTINGS on
// the channels that took new lane settings, and the next arming takes the new
// snapshot settings.

task automatic test_snap_commit_mid_record();
  waveform_t waves[$];
  longint first;
  longint spacing;

  first = param("first");
  spacing = param("spacing");
  snap_bring_up();
  snap_capture_set(0, 8, 1'b1);
  snap_capture_set(1, 9, 1'b1);
  snap_configure(SnapSingle, TapShaped, 16'h0100, 1, 100, 1024);
  commit_and_wait();
  snap_arm();

  // While record 0 fills: a new threshold and pole-zero constant on channel
  // 8, a new ENERGY_SHIFT on every channel, and new snapshot settings.
  wait_sample(first + 300);
  apb_write(CH_THR(8), thr(40, 80));
  apb_write(CH_PZ(8), 32'd3);
  apb_write(ENERGY, energy(40, 8, 4));
  snap_configure(SnapSingle, TapRaw, 16'h0100, 1, 50, 512);
  apb_write(COMMIT, 1);

  // While it is sent: a new WAVE_BUDGET and PRE, which act after the packet
  // and at the next arming.
  while (!(u_sink.words.size() > 0 && is_wave_packet(u_sink.words[0]))) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  apb_write(WAVE_BUDGET, 2250);
  apb_write(SNAP_PRE, 60);
  apb_write(COMMIT, 1);
  wait_waveforms(2, 20_000, "record 0");
  wait_commit_done(40_000);

  // record 1 takes the settings active at its arming
  wait_sample(first + spacing);
  snap_arm();
  wait_waveforms(4, 20_000, "record 1");

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 4);
  if (waves.size() == 4) begin
    for (int index = 0; index < 2; index++) begin
      expect_waveform($sformatf("record 0 packet %0d", index), waves[index], 0, TapShaped, index,
                      8 + index, 1024, 100);
      expect_status_bits($sformatf("record 0 packet %0d", index), waves[index], WaveSettings,
                         WaveSettings);
      expect_waveform($sformatf("record 1 packet %0d", index), waves[2+index], 0, TapRaw, index,
                      8 + index, 512, 60);
      expect_status_bits($sformatf("record 1 packet %0d", index), waves[2+index], 7'h0, 7'h7f);
    end
  end
endtask
