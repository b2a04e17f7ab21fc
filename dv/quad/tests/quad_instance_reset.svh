// One instance reset alone in mid-traffic while the block triggers

task automatic test_quad_instance_reset();
  int index;
  logic [31:0] state;
  index = int'(param("reset_instance"));
  start_run();
  wait_until(param("reset_at"));
  assert_reset(index);
  wait_until(param("release_at"));
  release_reset(index);
  // a write in the first cycle after the instance leaves reset
  start_instance(index);
  sink_random(index, int'(param("ready_percent")));
  wait_until(param("state_read_at"));
  block_read(INST_STATE, state);
  wait_until(param("run_end"));
  read_block_state();
endtask
