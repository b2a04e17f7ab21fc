// Probe: a SNAP_ARM acting in M(D) + 2 of an old period D that a relock cuts
// to k cycles (1 or 2), which is the first cycles of D + 1. The fill start is
// the first period a with M(a) >= X + 1, that is D + 2, so D + 1 still numbers
// its opens from the earlier fill start, under the new prescale.

task automatic test_probe_snap_cut_arm();
  logic [31:0] value;
  longint act;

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
    apb_write(SNAP_PRESCALE, 1);
    commit_and_wait();
    snap_arm();

    wait_sample(param($sformatf("force_at_%0d", index)));
    snap_force();
    wait_cycles(64);
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("prescale_%0d", index))));
    if (param($sformatf("force_done_%0d", index)) != 0) apb_write(SNAP_CTRL, snap_ctrl(SnapSingle, TapRaw, 1'b0));
    commit_and_wait();
    apb_read(SNAP_MISSED, value);

    phase_slip(index);
    fork
      begin
        if (param($sformatf("force_done_%0d", index)) != 0) begin
          // an ARM before the relock, then a FORCE whose write completes in M(D) + 2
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

    wait_cycles(64);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
    wait_snap_quiet(40_000);
  end
  wait_sample(param("samples") - 300);
endtask

// Decision trace of the unit, for the probe's report
initial begin
  wait (test_started);
  if (test_name == "probe_snap_cut_arm") begin
    forever begin
      @(posedge clk);
      if (u_dut.u_snap.u_record.u_decide.report && (u_dut.u_snap.u_record.u_decide.report_missed != 0 ||
          u_dut.u_snap.u_record.u_decide.report_captured))
        $display("TRACE cycle %0d decision %0d captured %0d missed %0d", cycle,
                 u_dut.u_snap.u_record.u_decide.decide_period, u_dut.u_snap.u_record.u_decide.report_captured,
                 u_dut.u_snap.u_record.u_decide.report_missed);
      if (u_dut.u_snap.u_record.snap_cmd.force_record)
        $display("TRACE cycle %0d force pulse", cycle);
      if (u_dut.u_snap.u_record.snap_cmd.arm)
        $display("TRACE cycle %0d arm pulse", cycle);
      if (u_dut.u_snap.u_record.tap_start && cycle > 57980 && cycle < 58020)
        $display("TRACE cycle %0d tap_start count+1 %0d force_due %0d force_next %0d sample_count %0d", cycle,
                 u_dut.u_snap.u_record.count + 1, u_dut.u_snap.u_record.u_decide.force_due,
                 u_dut.u_snap.u_record.u_decide.force_next, u_dut.u_snap.u_record.time_code.sample_count);
      if (u_dut.u_snap.u_record.fill_now)
        $display("TRACE cycle %0d fill start %0d", cycle, u_dut.u_snap.u_record.count + 1);
      if (u_dut.u_snap.u_record.arm_now)
        $display("TRACE cycle %0d arming, prescale %0d", cycle, u_dut.u_snap.u_record.snap_cfg.prescale);
      if (u_dut.u_snap.u_record.tap_start && u_dut.u_snap.u_record.u_decide.decide && u_dut.u_snap.u_record.u_decide.decide_step != 3)
        $display("TRACE cycle %0d decision %0d cut at step %0d", cycle, u_dut.u_snap.u_record.u_decide.decide_period, u_dut.u_snap.u_record.u_decide.decide_step);
    end
  end
end
