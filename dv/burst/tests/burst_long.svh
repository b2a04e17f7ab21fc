// A slow rise on every instance that only a long window catches

task automatic test_burst_long();
  logic [31:0] value;
  longint unsigned rise_start;

  power_on();
  configure();
  enable_at(param("enable_at"));
  rise_start = param("enable_at") + 1 + param("rise_from") * 4096;
  while (cycle < param("end") - 2000) begin
    run_until(cycle + 64 * 4096 < param("end") - 2000 ? cycle + 64 * 4096 : param("end") - 2000);
    read_status_registers();
  end
  if (pulses.size() == 0) begin
    fail("the slow rise never fired");
  end else begin
    if (pulses[0].cycle < rise_start) fail("trigger before the rise");
    if (pulses[0].value.level < param("min_level")) begin
      fail($sformatf("first trigger at level %0d, a short window", pulses[0].value.level));
    end
  end
  read_record();
endtask
