// A burst three hold-offs long: the first trigger freezes the averages, the retriggers do not

task automatic test_burst_retrigger();
  logic [31:0] value;
  bit seen;

  power_on();
  configure();
  enable_at(param("enable_at"));
  run_until(param("enable_at") + (param("burst_bin") - 2) * 4096);
  if (pulses.size() != 0) fail("trigger before the burst");
  wait_trigger(4 * 4096, seen);
  if (!seen) begin
    fail("no trigger on the burst");
  end else begin
    apb_read(STATUS, value);
    expect_value("FROZEN after the first trigger", value[StatusFrozen], 1);
    expect_value("HOLDOFF after the first trigger", value[StatusHoldoff], 1);
    read_record();
  end
  wait_trigger(3 * 4096 * (param("holdoff") + 1), seen);
  if (!seen) begin
    fail("no retrigger during the burst");
  end else begin
    apb_read(STATUS, value);
    expect_value("FROZEN after a retrigger", value[StatusFrozen], 0);
    expect_value("HOLDOFF after a retrigger", value[StatusHoldoff], 1);
    read_record();
  end
  while (cycle < param("end") - 2000) begin
    wait_trigger(param("end") - 2000 - cycle, seen);
    if (seen) begin
      apb_read(STATUS, value);
      read_record();
    end
  end
endtask
