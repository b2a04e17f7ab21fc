// One instance fires with MIN_DETECTORS 1 and not with 2; two fire with 2; three not with 4, four with 4

task automatic test_burst_coincidence();
  int count_before;
  longint unsigned result_cycle;

  power_on();
  configure();
  enable_at(param("enable_at"));
  for (int phase = 0; phase < param("phases"); phase++) begin
    run_until(param($sformatf("phase%0d_commit_at", phase)) - 200);
    write_settings($sformatf("phase%0d_", phase));
    commit_at(param($sformatf("phase%0d_commit_at", phase)));
    result_cycle = param($sformatf("phase%0d_result", phase));
    count_before = pulses.size();
    run_until(result_cycle + 100);
    if (param($sformatf("phase%0d_fires", phase)) != 0) begin
      if (pulses.size() != count_before + 1 || pulses[$].cycle != result_cycle) begin
        fail($sformatf("phase %0d: no trigger in cycle %0d", phase, result_cycle));
      end else begin
        expect_value($sformatf("phase %0d instances", phase), pulses[$].value.instances,
                     param($sformatf("phase%0d_instances", phase)));
      end
    end else if (pulses.size() != count_before) begin
      fail($sformatf("phase %0d: a trigger with too few instances", phase));
    end
    read_record();
  end
  run_until(param("end") - 1000);
endtask
