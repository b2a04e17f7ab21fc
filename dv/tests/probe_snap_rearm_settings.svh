// Probe: a CONTINUOUS re-arming at the end of a record takes the prescale of a
// COMMIT made while the record was held. When it falls in M(D) to M(D) + 2,
// the candidates of D are judged with that prescale.

task automatic test_probe_snap_rearm_settings();
  logic [31:0] value;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(1, 12));
  snap_capture_set(0, 0, 1'b1);
  snap_configure(SnapContinuous, TapRaw, 16'hffff, 1, 0, 2);
  commit_and_wait();
  sink_random(50);

  for (int index = 0; index < int'(param("rounds")); index++) begin
    wait_sample(param("first") + index * param("spacing") + 10);
    apb_write(SNAP_PRESCALE, 1);
    apb_write(COMMIT, 1);
    snap_arm();
    apb_write(SNAP_PRESCALE, 65535);
    apb_write(COMMIT, 1);
    wait_sample(param("first") + index * param("spacing") + 300);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
  end
  wait_sample(param("samples") - 300);
endtask

initial begin
  wait (test_started);
  if (test_name == "probe_snap_rearm_settings") begin
    forever begin
      @(posedge clk);
      if (u_dut.u_snap.u_record.u_decide.report && (u_dut.u_snap.u_record.u_decide.report_missed != 0 ||
          u_dut.u_snap.u_record.u_decide.report_captured))
        $display("TRACE cycle %0d decision %0d captured %0d missed %0d", cycle,
                 u_dut.u_snap.u_record.u_decide.decide_period, u_dut.u_snap.u_record.u_decide.report_captured,
                 u_dut.u_snap.u_record.u_decide.report_missed);
      if (u_dut.u_snap.u_record.arm_now)
        $display("TRACE cycle %0d arming, prescale %0d, tap_start %0d", cycle,
                 u_dut.u_snap.u_record.snap_cfg.prescale, u_dut.u_snap.u_record.tap_start);
    end
  end
end
