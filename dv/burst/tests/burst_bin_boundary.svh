// Reports on all 16 lanes in the cycles around bin boundaries, with band masks and bin lengths committed
// at and just before a boundary. Every bin fires, and its record shows the counts of each instance.
// Then counts placed exactly on the K2 and MIN_EXCESS edges of the test.

task automatic test_burst_bin_boundary();
  logic [31:0] value;
  longint unsigned result_cycle;
  int number;

  power_on();
  configure();
  enable_at(param("enable_at"));
  for (int index = 0; index < param("observed"); index++) begin
    number = int'(param($sformatf("observed_%0d", index)));
    result_cycle = param($sformatf("result_%0d", number));
    foreach (params.values[key]) begin
      if (key.substr(2, key.len() - 1) == "commit_at" && param(key) < result_cycle - 200 && param(key) > cycle) begin
        run_until(param(key) - 200);
        write_settings(key.substr(0, 1));
        commit_at(param(key));
      end
    end
    run_until(result_cycle + 20);
    if (pulses.size() == 0 || pulses[$].cycle != result_cycle) begin
      fail($sformatf("no trigger for bin %0d in cycle %0d", number, result_cycle));
    end
    apb_read(REC_BIN, value);
    expect_value("REC_BIN", value, number);
    for (int instance_index = 0; instance_index < Instances; instance_index++) begin
      apb_read(REC_S(instance_index), value);
      expect_value($sformatf("S of instance %0d in bin %0d", instance_index, number), value,
                   param($sformatf("s_%0d_%0d", number, instance_index)));
      apb_read(REC_B(instance_index), value);
    end
    read_status_registers();
  end

  // K2 and MIN_EXCESS met exactly pass, one count short fails
  run_until(param("edge_result") + 20);
  if (pulses.size() == 0 || pulses[$].cycle != param("edge_result")) begin
    fail($sformatf("no trigger on the test edges in cycle %0d", param("edge_result")));
  end else begin
    expect_value("instances passing on the edges", pulses[$].value.instances, param("edge_instances"));
  end
  read_record();
  run_until(param("end") - 1000);
endtask
