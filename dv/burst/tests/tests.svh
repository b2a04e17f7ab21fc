// Test procedures of the burst testbench, selected by +test

`include "burst_quiet.svh"
`include "burst_short.svh"
`include "burst_long.svh"
`include "burst_latch_rule.svh"
`include "burst_coincidence.svh"
`include "burst_warmup.svh"
`include "burst_retrigger.svh"
`include "burst_restart_in_holdoff.svh"
`include "burst_bin_boundary.svh"
`include "burst_saturated_bin.svh"
`include "burst_commit.svh"
`include "burst_reset_alone.svh"
`include "burst_random.svh"
`include "burst_level_sweep.svh"
`include "burst_config_upset.svh"
`include "burst_saturated_count.svh"
`include "burst_longest_bin.svh"
`include "burst_disable_saturated.svh"
`include "burst_retrigger_distance.svh"

// Each test runs in its own process, so that every procedure stays a
// separate function in a compiled model of the testbench.
bit test_started;
bit test_claimed;

`define BURST_TEST(NAME) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``NAME(); \
      finish_test(); \
    end \
  end

`BURST_TEST(burst_quiet)
`BURST_TEST(burst_short)
`BURST_TEST(burst_long)
`BURST_TEST(burst_latch_rule)
`BURST_TEST(burst_coincidence)
`BURST_TEST(burst_warmup)
`BURST_TEST(burst_retrigger)
`BURST_TEST(burst_restart_in_holdoff)
`BURST_TEST(burst_bin_boundary)
`BURST_TEST(burst_saturated_bin)
`BURST_TEST(burst_commit)
`BURST_TEST(burst_reset_alone)
`BURST_TEST(burst_random)
`BURST_TEST(burst_level_sweep)
`BURST_TEST(burst_config_upset)
`BURST_TEST(burst_saturated_count)
`BURST_TEST(burst_longest_bin)
`BURST_TEST(burst_disable_saturated)
`BURST_TEST(burst_retrigger_distance)

`undef BURST_TEST

task automatic run_test(input string name);
  test_started = 1'b1;
  #1;
  if (!test_claimed) $fatal(1, "no test named %s", name);
  wait (0);
endtask
