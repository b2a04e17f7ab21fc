// TIME_SET inside a record, once after its decision and once between its
// reference and its decision, REALIGN inside a third record and test-pattern
// mode on one lane inside a fourth, with the status flags

task automatic snap_time_set(input logic [47:0] load);
  apb_write(TIME_LOAD_HI, 32'(load[47:24]));
  apb_write(TIME_LOAD_LO, 32'(load[23:0]));
  apb_write(CMD, TIME_SET);
endtask

task automatic test_snap_time_set_realign();
  waveform_t waves[$];
  longint first;
  longint spacing;
  longint reference;

  first = param("first");
  spacing = param("spacing");
  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  snap_capture_set(0, 0, 1'b1);
  snap_capture_set(1, 13, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0001, 1, 200, 1024);
  commit_and_wait();
  // acquisition stays off, so the block is stopped for TIME_SET, and opens are candidates all the same
  wait_status(StatusStopped, 1'b1, 2_000);

  // record 0: TIME_SET after the decision
  snap_arm();
  wait_sample(first + param("square_at") + 200);
  snap_time_set(48'h0000_0070_0000);
  wait_waveforms(2, 20_000, "record 0");

  // record 1: the load lands between the reference and the decision, eight
  // samples after the square's first sample
  snap_arm();
  reference = first + spacing + param("square_at");
  apb_write(TIME_LOAD_HI, 32'h0);
  apb_write(TIME_LOAD_LO, 32'h80_0000);
  while (cycle + 4 < 4 * (reference + 8)) @(posedge clk);
  apb_write(CMD, TIME_SET);
  wait_waveforms(4, 20_000, "record 1");

  // record 2: REALIGN inside the record
  snap_arm();
  wait_sample(first + 2 * spacing + param("square_at") + 200);
  apb_write(CMD, REALIGN);
  wait_status(StatusLocked, 1'b1, 2_000);
  wait_waveforms(6, 20_000, "record 2");

  // record 3: lane 3, which carries channel 13, in test-pattern mode for a while
  snap_arm();
  wait_sample(first + 3 * spacing + param("square_at") + 200);
  apb_write(CTRL, 32'h1 << (TestPatternLsb + 3));
  wait_cycles(400);
  apb_write(CTRL, 32'h0);
  wait_waveforms(8, 20_000, "record 3");

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 8);
  if (waves.size() == 8) begin
    expect_status_bits("record 3 packet 0", waves[6], 7'h0, 7'h7f);
    expect_status_bits("record 3 packet 1", waves[7], WaveTestPattern | WaveInvalid, 7'h7f);
    for (int index = 0; index < 2; index++) begin
      expect_status_bits($sformatf("record 0 packet %0d", index), waves[index], WaveTimeSet,
                         WaveTimeSet | WaveRealign);
      expect_status_bits($sformatf("record 1 packet %0d", index), waves[2+index], WaveTimeSet,
                         WaveTimeSet | WaveRealign);
      expect_status_bits($sformatf("record 2 packet %0d", index), waves[4+index],
                         WaveRealign | WaveInvalid, WaveTimeSet | WaveRealign | WaveInvalid);
    end
    // the reference time is the decision's count less the samples back to the reference
    if (waves[2].reference > 48'h80_0000 || waves[2].reference + 48'd20 < 48'h80_0000) begin
      fail($sformatf("record 1 reference time %012h is not just under the load", waves[2].reference));
    end
  end
endtask
