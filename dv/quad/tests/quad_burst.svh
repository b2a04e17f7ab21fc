// A burst in the waveforms of two instances, and a burst packet on every stream

task automatic test_quad_burst();
  start_run();
  wait_until(param("run_end"));
  read_block_state();
endtask
