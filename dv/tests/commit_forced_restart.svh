// The forced-apply trains one sample earlier, for the filter restart against
// the baseline block grid

task automatic test_commit_forced_restart();
  run_forced_trains();
endtask
