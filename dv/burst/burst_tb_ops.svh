// Flight-procedure tasks of the burst testbench, included in the testbench scope

function automatic longint param(input string key);
  if (!params.exists(key)) begin
    fail($sformatf("stimulus parameter %s is missing", key));
    return 0;
  end
  return params.values[key];
endfunction

function automatic void expect_value(input string what, input longint seen, input longint expected);
  if (seen != expected) fail($sformatf("%s: %0h, expected %0h", what, seen, expected));
endfunction

// reset

// Assert rst_n in mid-cycle and release it in mid-cycle so that the first
// edge that sees it high is release_edge. The two-flop synchronizer holds
// the block in reset up to edge release_edge + 1.
task automatic reset_block(input longint unsigned release_edge);
  @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  reset_from = cycle;
  reset_until = release_edge + 1;
  $fdisplay(inputs_log, "%0d RESET_ASSERT", cycle);
  while (cycle + 1 < release_edge) @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b1;
  $fdisplay(inputs_log, "%0d RESET_RELEASE", cycle);
  if (cycle != release_edge) fail($sformatf("reset released for edge %0d, meant for %0d", cycle,
                                            release_edge));
  last_reset_release = cycle;
  pulses_since_reset = 0;
  irq_mask_written = 0;
  @(posedge clk);
endtask

// The power-on reset, released for the edge the stimulus names
task automatic power_on();
  longint unsigned release_edge;
  release_edge = param("release_at");
  reset_from = 0;
  reset_until = release_edge + 1;
  while (cycle + 1 < release_edge) @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b1;
  $fdisplay(inputs_log, "%0d RESET_RELEASE", cycle);
  if (cycle != release_edge) fail($sformatf("reset released for edge %0d, meant for %0d", cycle,
                                            release_edge));
  last_reset_release = cycle;
  out_of_reset = 1'b1;
  @(posedge clk);
endtask

// settings

// Write every shadowed register that the stimulus gives under the prefix.
task automatic write_settings(input string prefix = "");
  string key;
  if (params.exists({prefix, "bin_cycles"})) apb_write(BIN_CYCLES, param({prefix, "bin_cycles"}));
  if (params.exists({prefix, "bands"})) apb_write(BANDS, param({prefix, "bands"}));
  for (int pair = 0; pair < 2; pair++) begin
    key = $sformatf("%sch_mask_%0d", prefix, pair);
    if (params.exists(key)) apb_write(CH_MASK(pair), param(key));
  end
  if (params.exists({prefix, "counting"})) apb_write(COUNTING, param({prefix, "counting"}));
  if (params.exists({prefix, "average"})) apb_write(AVERAGE, param({prefix, "average"}));
  if (params.exists({prefix, "tests"})) apb_write(TESTS, param({prefix, "tests"}));
  if (params.exists({prefix, "ranges"})) apb_write(RANGES, param({prefix, "ranges"}));
  if (params.exists({prefix, "min_excess"})) apb_write(MIN_EXCESS, param({prefix, "min_excess"}));
  if (params.exists({prefix, "holdoff"})) apb_write(HOLDOFF, param({prefix, "holdoff"}));
  for (int level = 0; level < Levels; level++) begin
    key = $sformatf("%sk2_%0d", prefix, level);
    if (params.exists(key)) apb_write(K2(level), param(key));
  end
endtask

task automatic commit();
  apb_write(COMMIT, 32'h1);
endtask

// A COMMIT that completes in the given cycle
task automatic commit_at(input longint unsigned done);
  apb_write_at(done, COMMIT, 32'h1);
endtask

task automatic enable_at(input longint unsigned done);
  apb_write_at(done, CTRL, 32'h1);
endtask

task automatic disable_at(input longint unsigned done);
  apb_write_at(done, CTRL, 32'h0);
endtask

// Settings of the stimulus, made active while the block is disabled, and the
// interrupt mask
task automatic configure(input logic [31:0] irq_mask = 32'h7);
  write_settings();
  commit();
  apb_write(IRQ_MASK, irq_mask);
endtask

// reads

task automatic read_status_registers();
  logic [31:0] value;
  apb_read(STATUS, value);
  apb_read(BIN_NUMBER, value);
  apb_read(INST_STATE, value);
  apb_read(IRQ_STATUS, value);
endtask

task automatic read_record();
  logic [31:0] value;
  apb_read(TRIGGERS, value);
  apb_read(REC_BIN, value);
  apb_read(REC_INFO, value);
  for (int index = 0; index < Instances; index++) begin
    apb_read(REC_S(index), value);
    apb_read(REC_B(index), value);
  end
endtask

task automatic read_all();
  logic [31:0] value;
  read_status_registers();
  read_record();
  apb_read(SATURATED_BINS, value);
  apb_read(CONFIG_CORRECTIONS, value);
  apb_read(CTRL, value);
  apb_read(IRQ_MASK, value);
endtask

// Read STATUS, INST_STATE and the record at the given edges
task automatic read_at(input longint unsigned edge_index);
  wait_edge(edge_index);
  read_status_registers();
endtask

// pulses

function automatic int pulses_between(input longint unsigned first, input longint unsigned last);
  int count;
  count = 0;
  foreach (pulses[index]) if (pulses[index].cycle >= first && pulses[index].cycle <= last) count++;
  return count;
endfunction

// Wait for the next trigger pulse after the current edge, up to limit cycles.
task automatic wait_trigger(input longint limit, output bit seen);
  int count_before;
  longint unsigned start;
  count_before = pulses.size();
  start = cycle;
  seen = 1'b0;
  while (cycle - start < limit) begin
    @(posedge clk);
    #0;
    if (pulses.size() > count_before) begin
      seen = 1'b1;
      return;
    end
  end
endtask

task automatic run_until(input longint unsigned edge_index);
  wait_edge(edge_index);
endtask

// end of the test

task automatic finish_test();
  read_all();
  repeat (4) @(posedge clk);
  $fdisplay(inputs_log, "%0d FEED_END %0d", cycle, feed_records);
  $fdisplay(inputs_log, "%0d END", cycle);
  $display("tb: %0d trigger pulses, %0d reads, %0d feed records, %0d cycles", pulses.size(),
           apb_reads, feed_records, cycle);
  $fclose(inputs_log);
  $fclose(outputs_log);
  if (errors == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", errors);
  $finish;
endtask
