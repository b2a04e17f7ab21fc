// Each level fires alone, from level 9 down to level 0, then each range at level 0, with MIN_DETECTORS 1 to
// 4 among the phases. Then a disable in the middle of a pass.

task automatic test_burst_level_sweep();
  logic [31:0] value;
  longint unsigned result_cycle;
  string prefix;
  bit found;

  power_on();
  configure();
  enable_at(param("enable_at"));
  for (int phase = 0; phase < param("phases"); phase++) begin
    prefix = $sformatf("phase%0d_", phase);
    if (phase > 0) begin
      run_until(param({prefix, "commit_at"}) - 200);
      write_settings(prefix);
      commit_at(param({prefix, "commit_at"}));
    end
    result_cycle = param({prefix, "result"});
    run_until(result_cycle + 20);
    found = 1'b0;
    foreach (pulses[index]) begin
      if (pulses[index].cycle == result_cycle && pulses[index].value.level == param({prefix, "level"}) &&
          pulses[index].value.range_index == param({prefix, "range"})) begin
        found = 1'b1;
      end
    end
    if (!found) begin
      fail($sformatf("phase %0d: no trigger at level %0d, range %0d in cycle %0d", phase, param({prefix, "level"}),
                     param({prefix, "range"}), result_cycle));
    end
    read_record();
  end

  // a disable in mid-pass ends the pass with no result
  disable_at(param("disable_at"));
  apb_read(STATUS, value);
  expect_value("STATUS after the disable", value, 0);
  run_until(param("end") - 1000);
  if (pulses.size() > 0 && pulses[$].cycle > param("disable_at")) fail("trigger pulse after the disable");
endtask
