// A burst in the waveforms of two instances, and a burst packet on every
// stream among carry, PPS and UTC packets of nearby cycles

task automatic send_utc_words();
  utc_send_at(param("utc_at"), 32'(param("utc_word")));
  if (params.exists("utc_again_at")) utc_send_at(param("utc_again_at"), ~32'(param("utc_word")));
endtask

task automatic test_quad_burst();
  start_run();
  fork
    pps_pulse_at(param("pps_at"), 100);
    send_utc_words();
  join
  wait_until(param("run_end"));
  read_block_state();
endtask
