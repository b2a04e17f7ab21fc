// One instance reset alone in mid-traffic while the block triggers

// A read in the first cycle after the instance leaves reset, then acquisition
// once its buffer is rebuilt, so that no report meets the end of the rebuild
task automatic restart_instance(input int index);
  logic [31:0] status;
  inst_read(index, STATUS, status);
  wait_instance_status(index, StatusBufferReady, 6_000);
  start_instance(index);
  sink_random(index, int'(param("ready_percent")));
endtask

task automatic test_quad_instance_reset();
  int index;
  logic [31:0] state;
  index = int'(param("reset_instance"));
  start_run();
  wait_until(param("reset_at"));
  assert_reset(index);
  fork
    pps_pulse_at(param("pps_at"), 100);
    utc_send_at(param("utc_at"), 32'(param("utc_word")));
  join
  wait_until(param("release_at"));
  release_reset(index);
  fork
    restart_instance(index);
  join_none
  wait_until(param("state_read_at"));
  block_read(INST_STATE, state);
  pps_pulse_at(param("pps_again_at"), 100);
  wait_until(param("run_end"));
  read_block_state();
endtask
