// Test procedures of the four-instance testbench, selected by +test

`include "quad_burst.svh"
`include "quad_commit_thresholds.svh"
`include "quad_instance_reset.svh"
`include "quad_snap_burst.svh"

bit test_started;
bit test_claimed;

`define HDQ_QUAD_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`HDQ_QUAD_TEST(quad_burst)
`HDQ_QUAD_TEST(quad_commit_thresholds)
`HDQ_QUAD_TEST(quad_instance_reset)
`HDQ_QUAD_TEST(quad_snap_burst)

`undef HDQ_QUAD_TEST

task automatic run_test(input string name);
  test_started = 1'b1;
  #1;
  if (!test_claimed) $fatal(1, "no test named %s", name);
  wait (0);
endtask
