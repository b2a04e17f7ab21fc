// Kept, ready opens decided in D + 1 after a relock that cuts old period D to
// one cycle. Each round arms a SINGLE record on one trigger channel, captured
// by itself, well before the relock, so its open is accepted and its record
// starts on PRE or PRE + 1 samples before the open.

task automatic test_snap_cut_one_cycle_open();
  logic [31:0] value;
  int channel;

  bring_up();
  for (int each = 0; each < NumChannels; each++) begin
    apb_write(CH_MODE(each), FIXED);
    apb_write(CH_THR(each), thr(1050, 1100));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(1, 12));
  commit_and_wait();
  start_acquisition();

  for (int index = 0; index < int'(param("rounds")); index++) begin
    channel = int'(param($sformatf("channel_%0d", index)));
    snap_capture_set(0, channel, 1'b1);
    snap_configure(SnapSingle, TapRaw, 16'(1 << channel), 1,
                   int'(param($sformatf("pre_%0d", index))), int'(param("length")));
    commit_and_wait();

    // armed long before the open, so only the relock can spoil it
    wait_sample(param($sformatf("arm_at_%0d", index)));
    snap_arm();
    wait_cycles(64);
    apb_read(STATUS, value);
    expect_flag($sformatf("round %0d: STATUS.SNAP_ARMED after the ARM", index),
                value[StatusSnapArmed], 1'b1);

    phase_slip(index);
    apb_write_done_at(CMD, REALIGN, param($sformatf("act_%0d", index)) - 1);
    expect_relocked(index);

    // the counts once D + 1 is decided, then the record
    wait_cycles(64);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
    wait_snap_quiet(40_000);
  end
  wait_sample(param("samples") - 300);
endtask
