// Test-pattern mismatches on one lane, the saturating count and the interrupt

task automatic test_pattern_error_count();
  localparam int Lane = 2;
  localparam logic [31:0] PatternOn = ACQ_EN | (32'h1 << (TestPatternLsb + Lane));
  logic [31:0] value;
  longint unsigned switched_on;

  bring_up();
  set_all_thresholds(40, 64);
  for (int slot = 0; slot < 4; slot++) apb_write(CH_MODE(4 * Lane + slot), DISABLED);
  commit_and_wait();
  apb_write(IRQ_MASK, 32'h1 << IrqPatternError);
  start_acquisition();

  // counting pattern with the planted steps
  wait_sample(param("ramp_start") + 100);
  apb_write(CTRL, PatternOn);
  wait_sample(param("ramp_end") - 100);
  apb_write(CTRL, ACQ_EN);
  wait_cycles(8);
  for (int lane = 0; lane < 4; lane++) begin
    apb_read(PATTERN_ERRORS(lane), value);
    expect_count($sformatf("PATTERN_ERRORS(%0d) after the ramp", lane), value[15:0],
                 lane == Lane ? param("planted") : 0);
  end
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.PATTERN_ERROR", value[IrqPatternError], 1'b1);
  expect_flag("irq with PATTERN_ERROR unmasked", irq, 1'b1);

  // masked, then cleared
  apb_write(IRQ_MASK, 32'h0);
  wait_cycles(2);
  expect_flag("irq with every source masked", irq, 1'b0);
  apb_write(IRQ_MASK, 32'h1 << IrqPatternError);
  wait_cycles(2);
  expect_flag("irq unmasked again", irq, 1'b1);
  apb_write(IRQ_STATUS, 32'h1 << IrqPatternError);
  wait_cycles(2);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.PATTERN_ERROR after its clear", value[IrqPatternError], 1'b0);
  expect_flag("irq after the clear", irq, 1'b0);

  // The lane now holds a flat code, so all four channels mismatch on every
  // sample and the count stops at 65535 after about 16,400 samples.
  wait_sample(param("ramp_end") + 1000);
  apb_write(CTRL, PatternOn);
  wait_sample(param("ramp_end") + 1000 + 20_000);
  apb_read(PATTERN_ERRORS(Lane), value);
  expect_count("PATTERN_ERRORS saturated", value[15:0], 16'hffff);
  expect_flag("irq after mismatches on a flat lane", irq, 1'b1);
  apb_write(CTRL, ACQ_EN);
  wait_cycles(16);
  apb_read(PATTERN_ERRORS(Lane), value);
  expect_count("PATTERN_ERRORS held with the mode off", value[15:0], 16'hffff);

  // switching the mode on clears the count, and the read follows within a
  // few samples
  apb_write(CTRL, PatternOn);
  switched_on = apb_last_cycle;
  apb_read(PATTERN_ERRORS(Lane), value);
  if (longint'(value[15:0]) > longint'(apb_last_cycle - switched_on) + 8) begin
    fail($sformatf(
         "PATTERN_ERRORS(%0d) %0d right after the mode was switched on again", Lane, value[15:0]));
  end
  apb_write(CTRL, ACQ_EN);

  wait_sample(param("end") - 200);
  stop_acquisition();
endtask
