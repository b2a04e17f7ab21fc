// Lower thresholds on all four instances: every history restarts and nothing fires

task automatic lower_thresholds(input int index);
  for (int channel = 0; channel < NumChannels; channel++) begin
    inst_write(index, CH_THR(channel), thr(int'(param("thr_lo")), int'(param("thr_hi"))));
  end
  inst_write(index, COMMIT, 1);
endtask

task automatic test_quad_commit_thresholds();
  logic [31:0] state;
  start_run();
  wait_until(param("commit_at"));
  fork
    lower_thresholds(0);
    lower_thresholds(1);
    lower_thresholds(2);
    lower_thresholds(3);
  join
  // the block's state after the pass of the bin with the commits
  wait_until(param("restart_read_at"));
  block_read(INST_STATE, state);
  wait_until(param("run_end"));
  read_block_state();
endtask
