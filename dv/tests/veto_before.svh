// CPD opens 20 samples before each event

task automatic test_veto_before();
  veto_pairs("veto_before");
endtask
