// COMMITs that break a snapshot rule are refused whole: odd LENGTH, LENGTH out
// of range, PRE above 512 or above LENGTH, MODE 3, and a mode with no capture
// channel. A lane setting in the same COMMIT is refused with them. A CMD write
// with a refused TIME_SET arms nothing.

task automatic commit_expect_refused(input string what);
  logic slverr;
  logic [31:0] pending;
  apb_write_status(COMMIT, 32'h1, 4'hf, 3'b000, slverr);
  expect_flag({"PSLVERR on the COMMIT with ", what}, slverr, 1'b1);
  apb_read(COMMIT_PENDING, pending);
  expect_count({"COMMIT_PENDING after the refused COMMIT with ", what}, pending[15:0], 0);
endtask

task automatic test_snap_refused_commits();
  waveform_t waves[$];
  logic [31:0] value;
  logic slverr;

  snap_bring_up();
  apb_write(IRQ_STATUS, IrqAll);

  // every snapshot rule, each on its own over legal settings
  snap_capture_set(0, 4, 1'b1);
  snap_configure(SnapSingle, TapRaw, 16'h0, 1, 10, 64);
  apb_write(CH_THR(4), thr(40, 200));
  apb_write(SNAP_LENGTH, 63);
  commit_expect_refused("LENGTH 63");
  apb_write(SNAP_LENGTH, 0);
  commit_expect_refused("LENGTH 0");
  apb_write(SNAP_LENGTH, 1026);
  commit_expect_refused("LENGTH 1,026");
  apb_write(SNAP_LENGTH, 1024);
  apb_write(SNAP_PRE, 513);
  commit_expect_refused("PRE 513");
  apb_write(SNAP_LENGTH, 64);
  apb_write(SNAP_PRE, 66);
  commit_expect_refused("PRE 66 above LENGTH 64");
  apb_write(SNAP_PRE, 10);
  apb_write(SNAP_CTRL, snap_ctrl(3, TapRaw, 1'b0));
  commit_expect_refused("MODE 3");
  apb_write(SNAP_CTRL, snap_ctrl(SnapContinuous, TapRaw, 1'b0));
  snap_capture_set(0, 4, 1'b0);
  commit_expect_refused("CONTINUOUS and no capture channel");
  apb_read(IRQ_STATUS, value);
  expect_flag("COMMIT_DONE after refused COMMITs", value[IrqCommitDone], 1'b0);

  // Nothing was committed: the unit arms with MODE OFF and stays idle, and a
  // FORCE makes no record. Channel 4 keeps THR_HI 64 and opens on its pulse.
  snap_arm();
  wait_cycles(200);
  apb_read(STATUS, value);
  expect_flag("SNAP_ARMED after the refused COMMITs", value[StatusSnapArmed], 1'b0);
  snap_force();
  wait_sample(param("first") + 600);
  waveforms_of(waves);
  expect_count("waveform packets after the refused COMMITs", waves.size(), 0);
  apb_read(SNAP_MISSED, value);
  expect_count("SNAP_MISSED of an idle unit", value, 0);

  // The same settings made legal are taken, THR_HI 200 with them.
  snap_capture_set(0, 4, 1'b1);
  apb_write(SNAP_CTRL, snap_ctrl(SnapSingle, TapRaw, 1'b0));
  commit_and_wait();

  // acquisition is on, so the TIME_SET is refused and the ARM beside it does nothing
  apb_write_status(CMD, TIME_SET | SNAP_ARM, 4'hf, 3'b000, slverr);
  expect_flag("PSLVERR on TIME_SET and SNAP_ARM while running", slverr, 1'b1);
  wait_cycles(200);
  apb_read(STATUS, value);
  expect_flag("SNAP_ARMED after the refused CMD write", value[StatusSnapArmed], 1'b0);
  snap_arm();
  wait_cycles(4 * 40);
  snap_force();
  wait_waveforms(1, 20_000, "record after the legal COMMIT");
  waveforms_of(waves);
  if (waves.size() == 1) expect_waveform("record", waves[0], 1, TapRaw, 0, 4, 64, 10);
endtask
