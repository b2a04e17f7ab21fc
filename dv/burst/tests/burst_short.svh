// A two-bin spike on instances 1 and 2 fires once, at level 0, and freezes the averages

task automatic test_burst_short();
  logic [31:0] value;
  bit seen;

  power_on();
  configure();
  enable_at(param("enable_at"));
  run_until(param("spike_result") - 2 * 4096);
  if (pulses.size() != 0) fail("trigger before the spike");
  wait_trigger(3 * 4096, seen);
  if (!seen) begin
    fail("no trigger on the spike");
  end else begin
    expect_value("trigger cycle", pulses[$].cycle, param("spike_result"));
    expect_value("trigger instances", pulses[$].value.instances, param("spike_instances"));
    expect_value("trigger level", pulses[$].value.level, 0);
    read_record();
    apb_read(REC_BIN, value);
    expect_value("REC_BIN", value, param("spike_bin"));
    apb_read(STATUS, value);
    expect_value("STATUS after the trigger", value, 32'hd);
  end
  run_until(param("end") - 1000);
  if (pulses.size() != 1) fail($sformatf("%0d trigger pulses, expected one", pulses.size()));
endtask
