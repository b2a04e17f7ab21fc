// CPD opens 20 samples after each event

task automatic test_veto_after();
  veto_pairs("veto_after");
endtask
