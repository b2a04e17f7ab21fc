// Single-bit upsets of every copy of the shadow, pending and active settings under traffic, with
// COMMITs and a boundary loading the upset words, then upsets enough to saturate CONFIG_CORRECTIONS

// one watched upset: read back a shadow word, then wait for its correction
task automatic watched_upset(input int settings_set, input int word, input int copy, input int bit_index,
                             input bit counted, input string what);
  logic [31:0] value;
  bit seen;
  longint unsigned seen_at;
  flip_config_copy(settings_set, word, copy, bit_index);
  if (settings_set == ShadowSet) apb_read(addr_t'(12'h080 + 4 * word), value);
  wait_correction(CorrectionBound + 4, seen, seen_at);
  if (counted && !seen) fail($sformatf("%s: no correction within %0d cycles", what, CorrectionBound));
  apb_read(CONFIG_CORRECTIONS, value);
endtask

// An upset of a word that a load is due to overwrite in cycle load_at. A first upset of the word
// 90 cycles before shows when the scrubber reads it. If that correction comes early enough, a second
// upset just after it cannot be scrubbed before the load, which must win.
task automatic upset_before_load(input int settings_set, input int word, input longint unsigned load_at,
                                 input int bit_first, input int bit_second, output bit proven);
  bit seen;
  longint unsigned seen_at;
  wait_edge(load_at - 91);
  flip_config_copy(settings_set, word, 0, bit_first);
  wait_correction(76, seen, seen_at);
  proven = seen && cycle + 1 < load_at - 5;
  if (proven) flip_config_copy(settings_set, word, 1, bit_second);
  else note("first upset not yet corrected, so the second is left out");
endtask

// The same for a pending word and the COMMIT that loads it, which waits for the first correction.
// A late correction leaves too little time before the next scrub of the word, so the first upset
// is made again 36 cycles after it, which brings its next correction about 60 cycles after that.
task automatic upset_before_commit(input int word, input longint unsigned earliest, input int bit_first,
                                   input int bit_second, output bit proven);
  bit seen;
  longint unsigned seen_at;
  longint unsigned flipped_at;
  proven = 1'b0;
  wait_edge(earliest - 91);
  for (int attempt = 0; attempt < 3 && !proven; attempt++) begin
    flip_config_copy(PendingSet, word, 0, bit_first);
    flipped_at = cycle;
    wait_correction(CorrectionBound + 2, seen, seen_at);
    if (!seen) begin
      fail($sformatf("no correction of the pending word at %03h", 12'h080 + 4 * word));
      return;
    end
    proven = seen_at - flipped_at < 70;
    if (!proven) wait_edge(seen_at + 35);
  end
  flip_config_copy(PendingSet, word, 1, bit_second);
  commit_at(cycle + 6);
endtask

task automatic test_burst_config_upset();
  logic [31:0] value;
  bit seen;
  bit proven;
  longint unsigned seen_at;
  longint unsigned load_at;
  longint unsigned at;
  int word;
  int rounds;
  logic [31:0] used;
  logic [31:0] corrections;
  int bits[$];

  power_on();
  configure(IrqConfigUpset);
  enable_at(param("enable_at"));

  // every word of every set, and every copy of the words the tests depend on
  for (int index = 0; index < param("upsets"); index++) begin
    wait_edge(param($sformatf("upset%0d_at", index)) - 1);
    watched_upset(int'(param($sformatf("upset%0d_set", index))), int'(param($sformatf("upset%0d_word", index))),
                  int'(param($sformatf("upset%0d_copy", index))), int'(param($sformatf("upset%0d_bit", index))), 1'b1,
                  $sformatf("upset %0d", index));
  end
  read_all();

  // a shadow word upset just before the COMMIT that copies it, then the pending copy after the COMMIT
  run_until(param("a_commit_at") - 200);
  write_settings("a_");
  wait_edge(param("a_commit_at") - 13);
  flip_config_copy(ShadowSet, 8, 2, 4);
  commit_at(param("a_commit_at"));
  wait_correction(CorrectionBound, seen, seen_at);
  if (!seen) fail("no correction of the shadow MIN_EXCESS upset before the COMMIT");
  apb_read(MIN_EXCESS, value);
  expect_value("MIN_EXCESS after its upset", value, param("a_min_excess"));
  wait_edge(param("a_commit_at") + 150);
  watched_upset(PendingSet, 16, 1, 8, 1'b1, "pending K2(0) after the COMMIT");
  run_until(param("a_active_at") + 300);
  watched_upset(ActiveSet, 9, 0, 2, 1'b1, "active HOLDOFF after the COMMIT became active");
  read_all();

  // a pending word upset just before a COMMIT loads it, and an active word just before a boundary does
  run_until(param("c_commit_at") - 300);
  write_settings("c_");
  upset_before_commit(8, param("c_commit_at"), 1, 4, proven);
  wait_correction(CorrectionBound + 20, seen, seen_at);
  if (proven && seen) fail("the pending MIN_EXCESS upset just before a COMMIT was counted");
  apb_read(CONFIG_CORRECTIONS, value);
  upset_before_load(ActiveSet, 16, param("c_active_at"), 5, 8, proven);
  wait_correction(CorrectionBound + 20, seen, seen_at);
  if (proven && seen) fail("the active K2(0) upset just before the boundary that loads it was counted");
  apb_read(CONFIG_CORRECTIONS, value);
  wait_edge(param("c_active_at") + 300);
  watched_upset(ActiveSet, 8, 2, 1, 1'b1, "active MIN_EXCESS after the boundary");
  read_all();

  // a history setting: the pending TAU upset must not change the restart, nor the active LATCH the latches
  run_until(param("d_commit_at") - 200);
  write_settings("d_");
  commit_at(param("d_commit_at"));
  wait_edge(param("d_commit_at") + 150);
  watched_upset(PendingSet, 5, 1, 0, 1'b1, "pending TAU after the COMMIT");
  run_until(param("d_active_at") + 300);
  watched_upset(ActiveSet, 5, 0, 8, 1'b1, "active LATCH");
  wait_edge(param("d_active_at") + 4096 + 300);
  watched_upset(ActiveSet, 0, 2, 12, 1'b1, "active BIN_CYCLES");
  read_all();

  // Bulk: every word of every set once every 100 cycles, one copy and bit in use each time, with
  // the interrupt masked, since the corrections come too close to tell apart.
  apb_write(IRQ_MASK, 0);
  apb_read(CONFIG_CORRECTIONS, corrections);
  rounds = int'(param("bulk_rounds"));
  at = param("bulk_at");
  for (int round = 0; round < rounds; round++) begin
    if (round == param("bulk_pause")) begin
      at += 200;
      wait_edge(at - 100);
      apb_read(CONFIG_CORRECTIONS, value);
      expect_value("CONFIG_CORRECTIONS in the bulk pause", value, corrections + 60 * round);
    end
    wait_edge(at - 1);
    @(negedge clk);
    for (int settings_set = 0; settings_set < 3; settings_set++) begin
      for (word = 0; word < 26; word++) begin
        if (!setting_word(word)) continue;
        used = param($sformatf("used_%0d", word));
        bits.delete();
        for (int bit_index = 0; bit_index < 32; bit_index++) if (used[bit_index]) bits.push_back(bit_index);
        flip_copy_now(settings_set, word, (round + word + settings_set) % 3, bits[(round + 7 * settings_set) % bits.size()],
                      1'b1);
      end
    end
    at += 100;
  end
  wait_edge(at + 100);
  apb_read(CONFIG_CORRECTIONS, value);
  expect_value("CONFIG_CORRECTIONS after the bulk upsets", value, 65_535);
  apb_read(IRQ_STATUS, value);
  expect_value("IRQ_STATUS.CONFIG_UPSET after the bulk upsets", value & IrqConfigUpset, IrqConfigUpset);
  apb_write(IRQ_MASK, IrqConfigUpset);
  @(posedge clk);
  expect_value("irq with CONFIG_UPSET unmasked", irq, 1);
  read_all();
  run_until(param("end") - 1000);
endtask
