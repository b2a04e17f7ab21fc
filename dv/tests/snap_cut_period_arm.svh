// An arming and a FORCE in an old sample period D that a relock cuts to one
// or two cycles, after which M(D + 1) counts as M(D) + 4. A SNAP_ARM acting in
// M(D) + 2 starts its fill at D + 1, so the opens decided in D + 1 are numbered
// from 1 under the new prescale and all dropped by it. In the last round a
// SNAP_FORCE completes in M(D) + 2, and its reference is D + 1.

task automatic test_snap_cut_period_arm();
  logic [31:0] value;
  longint act;
  bit force_round;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(1, 12));
  snap_capture_set(0, 0, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'hffff, 1, 0, 1024, 1'b1);
  commit_and_wait();
  start_acquisition();

  for (int index = 0; index < int'(param("rounds")); index++) begin
    act = param($sformatf("act_%0d", index));
    force_round = param($sformatf("force_done_%0d", index)) != 0;
    apb_write(SNAP_PRESCALE, 1);
    commit_and_wait();
    snap_arm();

    // the FORCE record fills through the relock
    wait_sample(param($sformatf("force_at_%0d", index)));
    snap_force();
    wait_cycles(64);
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("prescale_%0d", index))));
    if (force_round) apb_write(SNAP_CTRL, snap_ctrl(SnapSingle, TapRaw, 1'b0));
    commit_and_wait();
    apb_read(SNAP_MISSED, value);

    phase_slip(index);
    fork
      begin
        if (force_round) begin
          apb_write_done_at(CMD, SNAP_ARM, param($sformatf("arm_done_%0d", index)));
          apb_write_done_at(CMD, REALIGN, act - 1);
          apb_write_done_at(CMD, SNAP_FORCE, param($sformatf("force_done_%0d", index)));
        end else begin
          apb_write_done_at(CMD, REALIGN, act - 1);
          apb_write_done_at(CMD, SNAP_ARM, param($sformatf("arm_done_%0d", index)));
        end
      end
      begin
        wait_past_edge(param($sformatf("burst_%0d", index)) - 2);
        burst_send(index, 0, 0, 1);
      end
    join
    expect_relocked(index);

    // the counts of the decisions in D - 1 to D + 2
    wait_cycles(64);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
    wait_snap_quiet(40_000);
  end
  wait_sample(param("samples") - 300);
endtask
