// Upsets of single copies of the shadow, pending and active configuration under traffic

localparam int ScrubPeriod = 244;

int unsigned upsets_expected;

// Wait two scrub periods, then the upset must be counted once and raise the interrupt.
task automatic expect_corrected(input string what);
  logic [31:0] value;
  wait_cycles(2 * ScrubPeriod + 8);
  upsets_expected++;
  apb_read(CONFIG_CORRECTIONS, value);
  expect_count($sformatf("CONFIG_CORRECTIONS after the upset of the %s", what), value[15:0],
               upsets_expected);
  apb_read(IRQ_STATUS, value);
  expect_flag($sformatf("IRQ_STATUS.CONFIG_UPSET after the upset of the %s", what),
              value[IrqConfigUpset], 1'b1);
  expect_flag($sformatf("irq after the upset of the %s", what), irq, 1'b1);
  apb_write(IRQ_STATUS, 32'h1 << IrqConfigUpset);
  wait_cycles(2);
  expect_flag($sformatf("irq after clearing CONFIG_UPSET (%s)", what), irq, 1'b0);
endtask

// Two upsets of one bit in two copies, a scrub period apart, each corrected
// before the next, so the voted value never changes.
task automatic upset_twice(input int word, input int first_copy, input int second_copy,
                           input int bit_index);
  flip_config_copy(word, first_copy, bit_index);
  expect_corrected(upset_names[word]);
  flip_config_copy(word, second_copy, bit_index);
endtask

task automatic expect_shadow(input addr_t addr, input logic [31:0] value);
  logic [31:0] seen;
  apb_read(addr, seen);
  if (seen !== value) begin
    fail($sformatf("%s reads %08h with one copy upset, expected %08h", reg_name(addr), seen, value
         ));
  end
endtask

task automatic test_config_upset_under_traffic();
  logic [31:0] value;
  longint next_step;
  longint spacing;

  upsets_expected = 0;
  next_step = param("first_upset");
  spacing = param("spacing");
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  apb_write(IRQ_MASK, 1 << IrqConfigUpset);
  sink_random(70);
  start_acquisition();
  apb_read(CONFIG_CORRECTIONS, value);
  expect_count("CONFIG_CORRECTIONS after reset", value[15:0], 0);

  // Shadow words upset just before a COMMIT: the second upset of each bit
  // comes after the first was corrected, so the COMMIT takes the right value.
  // An uncorrected NORMAL_DEADTIME of 194 would change classes and dead
  // times, a SHARE of 0 would drop events and a THR_HI of 0 would open on
  // noise.
  wait_sample(next_step);
  upset_twice(UpsetShadowDeadtime, 0, 1, 8);
  expect_shadow(NORMAL_DEADTIME, 32'd450);
  apb_write(COMMIT, 1);
  expect_corrected("shadow NORMAL_DEADTIME, committed");
  wait_commit_done(20_000);

  next_step += spacing;
  wait_sample(next_step);
  upset_twice(UpsetShadowShare, 2, 0, 8);
  expect_shadow(SHARE, 32'd256);
  apb_write(COMMIT, 1);
  expect_corrected("shadow SHARE, committed");
  wait_commit_done(20_000);

  next_step += spacing;
  wait_sample(next_step);
  upset_twice(UpsetShadowThreshold9, 2, 1, 22);
  expect_shadow(CH_THR(9), thr(40, 64));
  apb_write(COMMIT, 1);
  expect_corrected("shadow CH_THR(9), committed");
  wait_commit_done(20_000);

  // pending words while the channels take them
  next_step += spacing;
  wait_sample(next_step);
  apb_write(COMMIT, 1);
  upset_twice(UpsetPendingDeadtime, 1, 2, 8);
  expect_corrected("pending NORMAL_DEADTIME");
  upset_twice(UpsetPendingThreshold9, 0, 2, 22);
  expect_corrected("pending CH_THR(9)");
  wait_commit_done(20_000);

  // active settings, well away from any take of a set
  next_step += spacing;
  wait_sample(next_step);
  upset_twice(UpsetActiveChannel9, 0, 1, 0);
  expect_corrected("active channel 9");
  upset_twice(UpsetActiveSystem, 2, 1, 0);
  expect_corrected("active system");

  // The mask bit of the upset interrupt itself, so a wrong vote would keep irq low
  upset_twice(UpsetIrqMask, 1, 0, IrqConfigUpset);
  expect_corrected("IRQ_MASK");

  wait_sample(param("end") - 500);
  read_all_groups();
  stop_acquisition();
  apb_read(CONFIG_CORRECTIONS, value);
  expect_count("CONFIG_CORRECTIONS at the end", value[15:0], upsets_expected);
endtask
