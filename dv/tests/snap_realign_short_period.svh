// Snapshot decisions in an old sample period that a relock cuts to two and
// to three cycles, while a FORCE record fills: the FORCE, the burst and the
// opens of the lanes the short period still decides are missed, the opens
// of the other lanes are counted nowhere, not even by the prescale

task automatic test_snap_realign_short_period();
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
    apb_write(SNAP_PRESCALE, 32'(param($sformatf("prescale_%0d", index))));
    commit_and_wait();
    snap_arm();

    // the FORCE record fills through the relock
    wait_sample(param($sformatf("force_at_%0d", index)));
    snap_force();
    wait_cycles(64);
    apb_read(STATUS, value);
    expect_flag($sformatf("round %0d: STATUS.SNAP_FILLING after the FORCE", index),
                value[StatusSnapFilling], 1'b1);
    apb_read(SNAP_MISSED, value);

    phase_slip(index);
    fork
      apb_write_done_at(CMD, REALIGN, act - 1);
      begin
        wait_past_edge(param($sformatf("burst_%0d", index)) - 2);
        burst_send(index, 0, 0, 1);
        if (last_burst_edge != param($sformatf("burst_%0d", index))) begin
          fail($sformatf("round %0d: burst pulse at edge %0d, meant for %0d", index,
                         last_burst_edge, param($sformatf("burst_%0d", index))));
        end
      end
    join
    expect_relocked(index);

    // the counts of the decisions in D - 1 to D + 1
    wait_cycles(64);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
    wait_snap_quiet(40_000);
  end
  wait_sample(param("samples") - 300);
endtask
