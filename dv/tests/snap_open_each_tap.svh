// Records opened by a trigger channel on every tap, with PRE 0 and 1 at LENGTH 2
// and PRE 511 and 512 at LENGTH 1,024, each on an odd and an even reference

task automatic test_snap_open_each_tap();
  waveform_t waves[$];
  int records;
  int trigger;
  int tap;
  int pre;
  int length;

  records = int'(param("records"));
  trigger = int'(param("trigger"));
  snap_bring_up();
  snap_capture_set(0, trigger, 1'b1);

  for (int index = 0; index < records; index++) begin
    tap = int'(param($sformatf("tap_%0d", index)));
    pre = int'(param($sformatf("pre_%0d", index)));
    length = int'(param($sformatf("length_%0d", index)));
    // Only snapshot settings change, so the COMMIT need not wait for the
    // channels, and the arming takes it.
    snap_configure(SnapSingle, tap, 16'(1 << trigger), 1, pre, length);
    apb_write(COMMIT, 1);
    wait_sample(param($sformatf("arm_%0d", index)));
    snap_arm();
    wait_waveforms(index + 1, 4 * 1500, $sformatf("record %0d", index));
  end

  waveforms_of(waves);
  expect_count("waveform packets", waves.size(), records);
  foreach (waves[index]) begin
    string what;
    what = $sformatf("record %0d", index);
    expect_waveform(what, waves[index], 0, int'(param($sformatf("tap_%0d", index))), 0, trigger,
                    int'(param($sformatf("length_%0d", index))),
                    int'(param($sformatf("pre_%0d", index))));
    expect_count({what, " opening channel"}, waves[index].opener, trigger);
  end
  // the two records of each tap and PRE start on references of either parity
  for (int index = 0; index + 1 < waves.size(); index += 2) begin
    if (odd_start(waves[index], int'(param($sformatf("pre_%0d", index)))) ==
        odd_start(waves[index+1], int'(param($sformatf("pre_%0d", index + 1))))) begin
      fail($sformatf("records %0d and %0d start on references of the same parity", index,
                     index + 1));
    end
  end
endtask
