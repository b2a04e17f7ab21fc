// Triggers exactly 2^TAU bins and 2^TAU + 1 bins after the one before, at TAU 1, 2 and 3, with
// HOLDOFF 2^TAU - 1: the first makes a retrigger, the second freezes the averages again

task automatic test_burst_retrigger_distance();
  logic [31:0] value;
  string prefix;
  string key;
  string where;
  longint unsigned result_cycle;

  power_on();
  configure();
  enable_at(param("enable_at"));
  for (int phase = 0; phase < param("phases"); phase++) begin
    prefix = $sformatf("phase%0d_", phase);
    if (params.exists({prefix, "commit_at"})) begin
      run_until(param({prefix, "commit_at"}) - 200);
      write_settings(prefix);
      commit_at(param({prefix, "commit_at"}));
    end
    for (int index = 0; index < param({prefix, "spikes"}); index++) begin
      key = $sformatf("%sspike%0d_", prefix, index);
      where = $sformatf("the trigger at bin %0d with TAU %0d", param({key, "bin"}), param({prefix, "tau"}));
      result_cycle = param({key, "result"});

      // the pass of the bin before leaves the spike's bin out of any hold-off
      run_until(result_cycle - 4096 + 100);
      apb_read(STATUS, value);
      expect_value({"HOLDOFF before ", where}, value[StatusHoldoff], 0);
      apb_read(INST_STATE, value);
      expect_value({"READY before ", where}, ready_bits(value), 4'hf);

      run_until(result_cycle + 20);
      if (pulses.size() == 0 || pulses[$].cycle != result_cycle) begin
        fail($sformatf("no pulse in cycle %0d for %s", result_cycle, where));
        continue;
      end
      apb_read(STATUS, value);
      expect_value({"FROZEN after ", where}, value[StatusFrozen], param({key, "frozen"}));
      expect_value({"HOLDOFF after ", where}, value[StatusHoldoff], 1);
      read_record();
      apb_read(REC_BIN, value);
      expect_value({"REC_BIN of ", where}, value, param({key, "bin"}));
      apb_write(IRQ_STATUS, IrqTrigger);
    end
  end
  run_until(param("end") - 1000);
  read_all();
endtask
