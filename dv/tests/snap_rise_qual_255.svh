// RISE_QUAL 255 with PRE 512 and LENGTH 1,024: the open is decided 260 samples
// after its open sample, and the record is still whole

task automatic test_snap_rise_qual_255();
  waveform_t waves[$];
  int trigger;
  int step_index;

  trigger = int'(param("trigger"));
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(QUAL, qual(255, 12));
  snap_capture_set(0, trigger, 1'b1);
  snap_capture_set(1, trigger - 1, 1'b1);
  snap_configure(SnapContinuous, TapRaw, 16'(1 << trigger), 1, 512, 1024);
  commit_and_wait();
  start_acquisition();
  snap_arm();
  wait_sample(param("first") + 2 * param("spacing"));
  wait_waveforms(4, 20_000, "two records");
  snap_abort();
  apb_write(SNAP_CTRL, snap_ctrl(SnapOff, TapRaw, 1'b0));
  apb_write(COMMIT, 1);
  snap_arm();

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), 4);
  foreach (waves[index]) begin
    expect_waveform($sformatf("packet %0d", index), waves[index], 0, TapRaw, index % 2,
                    index % 2 == 0 ? trigger : trigger - 1, 1024, 512);
    expect_status_bits($sformatf("packet %0d", index), waves[index], 7'h0, 7'h7f);
  end
  if (waves.size() == 4) begin
    if (odd_start(waves[0], 512) == odd_start(waves[2], 512)) begin
      fail("both records start on references of the same parity");
    end
    // the step is at the reference sample of the trigger channel, with the
    // pedestal before it and the pulse after
    for (int index = 0; index < 4; index += 2) begin
      step_index = waves[index].pre_used;
      if (int'(waves[index].samples[step_index][14:0]) -
          int'(waves[index].samples[step_index-1][14:0]) < 500 ||
          int'(waves[index].samples[0][14:0]) > 1100) begin
        fail($sformatf("record %0d: no step at record sample %0d", index / 2, step_index));
      end
    end
  end
endtask
