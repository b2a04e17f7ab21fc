// Disables at several distances from the boundary that ends a bin with two saturated counts and a
// firing pass: only the one that acts in the result cycle adds to SATURATED_BINS and sets SATURATED

task automatic test_burst_disable_saturated();
  logic [31:0] value;
  string prefix;
  string where;
  int count_before;

  power_on();
  configure();
  for (int step = 0; step < param("steps"); step++) begin
    prefix = $sformatf("step%0d_", step);
    where = $sformatf("after the disable %0d cycles after the boundary", param({prefix, "distance"}));
    enable_at(param({prefix, "enable_at"}));
    count_before = pulses.size();
    disable_at(param({prefix, "disable_at"}));
    run_until(param({prefix, "read_at"}));
    apb_read(SATURATED_BINS, value);
    expect_value({"SATURATED_BINS ", where}, value, param({prefix, "saturated"}));
    apb_read(IRQ_STATUS, value);
    expect_value({"IRQ_STATUS.SATURATED ", where}, value & IrqSaturated,
                 param({prefix, "kept"}) != 0 ? IrqSaturated : 0);
    expect_value({"trigger pulses ", where}, pulses.size() - count_before, param({prefix, "kept"}));
    read_all();
    apb_write(IRQ_STATUS, IrqTrigger | IrqSaturated);
  end
  run_until(param("end") - 1000);
endtask
