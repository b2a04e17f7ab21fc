// A CONTINUOUS re-arming at the end of a record takes the prescale of a COMMIT
// made while the record was held. When it falls in M(D) to M(D) + 2, the opens
// of D are judged with that prescale, against the state before the re-arming.

task automatic test_snap_rearm_settings();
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
    // The sink holds the record until the COMMIT of 65535, held on the bus
    // while the unit counts under the new prescale, has completed
    sink_never_ready();
    snap_arm();
    apb_write(SNAP_PRESCALE, 65535);
    apb_write(COMMIT, 1);
    sink_random(50);
    wait_sample(param("first") + index * param("spacing") + 300);
    apb_read(SNAP_MISSED, value);
    apb_read(SNAP_CAPTURES, value);
  end
  wait_sample(param("samples") - 300);
endtask
