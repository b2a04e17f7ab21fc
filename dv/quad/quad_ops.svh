// Operations on the four instances and the block, included in the testbench scope

function automatic void fail(input string message);
  $error("%s (test %s, seed %0d, cycle %0d)", message, test_name, seed, cycle);
  errors++;
endfunction

function automatic void note(input string message);
  $display("tb: cycle %0d: %s", cycle, message);
endfunction

function automatic void kick();
  last_progress = cycle;
endfunction

function automatic longint param(input string key);
  if (!params.exists(key)) begin
    fail($sformatf("stimulus parameter %s is missing", key));
    return 0;
  end
  return params.values[key];
endfunction

// waiting

task automatic wait_cycles(input longint count);
  for (longint index = 0; index < count; index++) begin
    @(posedge clk);
    if (index % 1024 == 0) kick();
  end
  kick();
endtask

// Return at the edge whose index is `edge_index`.
task automatic wait_until(input longint edge_index);
  if (longint'(cycle) > edge_index) begin
    fail($sformatf("wait_until: edge %0d has already passed", edge_index));
    return;
  end
  while (longint'(cycle) < edge_index) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  kick();
endtask

// ADC models, sinks and monitors of each instance

function automatic void setup_adc(input int index);
  string prefix;
  string path;
  int skew;
  bit opened;
  prefix = $sformatf("inst%0d_", index);
  path = $sformatf("%s/inst%0d/adc.bin", out_dir, index);
  for (int lane = 0; lane < NumLanes; lane++) begin
    skew = int'(params.get_or($sformatf("%slane_skew_%0d", prefix, lane), 0));
    case (index)
      0: g_inst[0].u_adc.set_skew(lane, skew);
      1: g_inst[1].u_adc.set_skew(lane, skew);
      2: g_inst[2].u_adc.set_skew(lane, skew);
      default: g_inst[3].u_adc.set_skew(lane, skew);
    endcase
    $fdisplay(inputs_log[index], "0 SKEW %0d %0d", lane, skew);
  end
  case (index)
    0: opened = g_inst[0].u_adc.open(path);
    1: opened = g_inst[1].u_adc.open(path);
    2: opened = g_inst[2].u_adc.open(path);
    default: opened = g_inst[3].u_adc.open(path);
  endcase
  if (!opened) $fatal(1, "cannot read %s", path);
endfunction

function automatic void setup_adcs();
  for (int index = 0; index < NumInstances; index++) setup_adc(index);
  g_inst[0].u_sink.set_seed(seed * 4 + 0);
  g_inst[1].u_sink.set_seed(seed * 4 + 1);
  g_inst[2].u_sink.set_seed(seed * 4 + 2);
  g_inst[3].u_sink.set_seed(seed * 4 + 3);
endfunction

// Sink modes, logged so that the model can replay the departures
function automatic void sink_random(input int index, input int unsigned percent);
  case (index)
    0: g_inst[0].u_sink.random_ready(percent);
    1: g_inst[1].u_sink.random_ready(percent);
    2: g_inst[2].u_sink.random_ready(percent);
    default: g_inst[3].u_sink.random_ready(percent);
  endcase
  $fdisplay(inputs_log[index], "%0d SINK random %0d", cycle, percent);
endfunction

function automatic void sink_always_ready(input int index);
  case (index)
    0: g_inst[0].u_sink.always_ready();
    1: g_inst[1].u_sink.always_ready();
    2: g_inst[2].u_sink.always_ready();
    default: g_inst[3].u_sink.always_ready();
  endcase
  $fdisplay(inputs_log[index], "%0d SINK always", cycle);
endfunction

function automatic int sink_errors();
  return g_inst[0].u_sink.errors + g_inst[1].u_sink.errors + g_inst[2].u_sink.errors +
      g_inst[3].u_sink.errors;
endfunction

function automatic int model_errors();
  return g_inst[0].u_adc.errors + g_inst[1].u_adc.errors + g_inst[2].u_adc.errors +
      g_inst[3].u_adc.errors + g_inst[0].u_monitor.errors + g_inst[1].u_monitor.errors +
      g_inst[2].u_monitor.errors + g_inst[3].u_monitor.errors;
endfunction

function automatic void end_feed_logs();
  g_inst[0].u_monitor.end_log();
  g_inst[1].u_monitor.end_log();
  g_inst[2].u_monitor.end_log();
  g_inst[3].u_monitor.end_log();
endfunction

// APB, to instance 0 to 3 or to the block (port 4), logged in its own input log

task automatic port_transfer(input int port, input bit write, input logic [11:0] addr,
                             input logic [31:0] wdata, input logic [3:0] strb,
                             output logic [31:0] rdata, output logic slverr);
  int log_file;
  apb[port].transfer(write, addr, wdata, strb, 3'b000, rdata, slverr);
  kick();
  log_file = (port == BlockPort) ? block_log : inputs_log[port];
  if ($isunknown(slverr) || (!write && !slverr && $isunknown(rdata))) begin
    fail($sformatf("apb port %0d: unknown PRDATA or PSLVERR at address %03h", port, addr));
  end
  if (write) begin
    $fdisplay(log_file, "%0d APBW %03h %08h %1h 0 %0d", apb[port].done_cycle, addr, wdata, strb,
              slverr);
  end else begin
    $fdisplay(log_file, "%0d APBR %03h %08h %0d", apb[port].done_cycle, addr, rdata, slverr);
  end
endtask

task automatic inst_write(input int index, input logic [11:0] addr, input logic [31:0] data);
  logic [31:0] unused;
  logic slverr;
  port_transfer(index, 1'b1, addr, data, 4'hf, unused, slverr);
  if (slverr) fail($sformatf("instance %0d: PSLVERR on write of %08h to %s", index, data, reg_name(addr)));
endtask

task automatic inst_read(input int index, input logic [11:0] addr, output logic [31:0] data);
  logic slverr;
  port_transfer(index, 1'b0, addr, 32'h0, 4'h0, data, slverr);
  if (slverr) fail($sformatf("instance %0d: PSLVERR on read of %s", index, reg_name(addr)));
endtask

task automatic block_write(input block_addr_t addr, input logic [31:0] data);
  logic [31:0] unused;
  logic slverr;
  port_transfer(BlockPort, 1'b1, addr, data, 4'hf, unused, slverr);
  if (slverr) fail($sformatf("block: PSLVERR on write of %08h to %03h", data, addr));
endtask

task automatic block_read(input block_addr_t addr, output logic [31:0] data);
  logic slverr;
  port_transfer(BlockPort, 1'b0, addr, 32'h0, 4'h0, data, slverr);
  if (slverr) fail($sformatf("block: PSLVERR on read of %03h", addr));
endtask

// The same write to every instance, at once
task automatic all_write(input logic [11:0] addr, input logic [31:0] data);
  fork
    inst_write(0, addr, data);
    inst_write(1, addr, data);
    inst_write(2, addr, data);
    inst_write(3, addr, data);
  join
endtask

// time inputs

// The shared source raises PPS mid-cycle after the next edge, so a call two
// edges ahead gives the planned edge. The edge goes in every input log, and
// the model drops it for an instance in reset.
task automatic pps_pulse_at(input longint edge_index, input int high_cycles);
  wait_until(edge_index - 2);
  u_time.pps_pulse(high_cycles);
  for (int index = 0; index < NumInstances; index++) begin
    $fdisplay(inputs_log[index], "%0d PPS", u_time.last_pps_edge);
  end
  if (longint'(u_time.last_pps_edge) != edge_index) begin
    fail($sformatf("PPS edge sampled at %0d, planned for %0d", u_time.last_pps_edge, edge_index));
  end
  kick();
endtask

// A UTC strobe sampled at the given edge, with the same two-edge lead
task automatic utc_send_at(input longint edge_index, input logic [31:0] word);
  wait_until(edge_index - 2);
  u_time.utc_send(word);
  for (int index = 0; index < NumInstances; index++) begin
    $fdisplay(inputs_log[index], "%0d UTC %08h", u_time.last_utc_edge, word);
  end
  if (longint'(u_time.last_utc_edge) != edge_index) begin
    fail($sformatf("UTC strobe sampled at %0d, planned for %0d", u_time.last_utc_edge, edge_index));
  end
  kick();
endtask

// Start cycle of sample period `count` of one instance, from TIME_NOW_LO
// reads before any load. A read whose setup cycle is s returns the count of
// cycle s - 2, so each read bounds the start of its period to four cycles,
// and reads at the four phases pin it.
task automatic find_period_grid(input int index, output longint first_cycle,
                                output longint first_count);
  logic [31:0] value;
  longint low, high, seen_at;
  low = 0;
  high = longint'(cycle) + 1_000_000;
  for (int read_index = 0; read_index < 16 && low != high; read_index++) begin
    inst_read(index, TIME_NOW_LO, value);
    seen_at = longint'(apb[index].setup_cycle) - 2;
    if (read_index == 0) first_count = longint'(value[23:0]);
    seen_at -= 4 * (longint'(value[23:0]) - first_count);
    if (seen_at - 3 > low) low = seen_at - 3;
    if (seen_at < high) high = seen_at;
    wait_cycles(1 + read_index % 2);
  end
  if (low != high) fail($sformatf("instance %0d: period grid not found from TIME_NOW_LO", index));
  first_cycle = low;
endtask

// Load the counter of one stopped instance so that PTime wraps to 0 at the
// sample period `wrap_offset` periods after the one holding cycle `target`,
// giving STime `stime` + 1 there.
task automatic time_set_wrap_at(input int index, input longint target, input int wrap_offset,
                                input logic [23:0] stime);
  logic [31:0] unused;
  longint grid_cycle, grid_count, latency, call_edge, write_edge;
  longint target_count, load_count;
  logic [23:0] ptime;
  wait_instance_status(index, StatusStopped, 2_000);
  find_period_grid(index, grid_cycle, grid_count);

  // write latency from a call just after an edge
  @(posedge clk);
  call_edge = longint'(cycle);
  inst_read(index, ID, unused);
  latency = longint'(apb[index].done_cycle) - call_edge;
  inst_write(index, TIME_LOAD_HI, 32'(stime));

  // A write that completes at edge w loads at the first period that starts
  // after cycle w + 1.
  call_edge = longint'(cycle) + latency + 16;
  write_edge = call_edge + latency;
  target_count = grid_count + (target - grid_cycle) / 4 + wrap_offset;
  load_count = grid_count + (write_edge + 2 - grid_cycle + 3) / 4;
  ptime = 24'(-(target_count - load_count));
  inst_write(index, TIME_LOAD_LO, 32'(ptime));
  wait_until(call_edge);
  inst_write(index, CMD, TIME_SET);
  if (longint'(apb[index].done_cycle) != write_edge) begin
    fail($sformatf("instance %0d: TIME_SET done at edge %0d, planned for %0d", index,
                   apb[index].done_cycle, write_edge));
  end
  note($sformatf("instance %0d: %06h_%06h loaded at period %0d, wrap at period %0d", index, stime,
                 ptime, load_count, target_count));
endtask

// resets

// Reset lines are asserted and released mid-cycle, so the edge logged is the
// first that sees the new level.
task automatic assert_reset(input int index);
  @(posedge clk);
  #(ClockPeriod / 4);
  if (index == BlockPort) begin
    block_rst_n = 1'b0;
    $fdisplay(block_log, "%0d RESET_ASSERT", cycle);
  end else begin
    rst_n[index] = 1'b0;
    $fdisplay(inputs_log[index], "%0d RESET_ASSERT", cycle);
  end
  kick();
endtask

task automatic release_reset(input int index);
  @(posedge clk);
  #(ClockPeriod / 4);
  if (index == BlockPort) begin
    block_rst_n = 1'b1;
    $fdisplay(block_log, "%0d RESET_RELEASE", cycle);
  end else begin
    rst_n[index] = 1'b1;
    $fdisplay(inputs_log[index], "%0d RESET_RELEASE", cycle);
  end
  kick();
endtask

task automatic wait_instance_status(input int index, input int bit_index, input longint limit);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    inst_read(index, STATUS, status);
    if (status[bit_index]) return;
    if (cycle - start > limit) begin
      fail($sformatf("instance %0d: STATUS bit %0d not set after %0d cycles", index, bit_index, limit));
      return;
    end
    wait_cycles(8);
  end
endtask

task automatic wait_locked(input int index, input longint limit);
  wait_instance_status(index, StatusLocked, limit);
endtask

// Release the power-on reset of the block and every instance in one cycle,
// then wait until every instance has locked.
task automatic power_on();
  for (int index = 0; index < NumInstances; index++) begin
    $fdisplay(inputs_log[index], "0 RESET_ASSERT");
  end
  $fdisplay(block_log, "0 RESET_ASSERT");
  repeat (8) @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = '1;
  block_rst_n = 1'b1;
  for (int index = 0; index < NumInstances; index++) begin
    $fdisplay(inputs_log[index], "%0d RESET_RELEASE", cycle);
  end
  $fdisplay(block_log, "%0d RESET_RELEASE", cycle);
  kick();
  fork
    wait_locked(0, 2_000);
    wait_locked(1, 2_000);
    wait_locked(2, 2_000);
    wait_locked(3, 2_000);
  join
endtask

// Acquisition with burst packets on one instance
task automatic start_instance(input int index);
  inst_write(index, CTRL, ACQ_EN | BURST_EN);
endtask

// Block settings from the stimulus parameters, committed while the block is
// disabled so that they act at once
task automatic configure_block();
  block_write(BIN_CYCLES, 32'(param("bin_cycles")));
  block_write(AVERAGE, average(int'(param("tau")), int'(param("latch"))));
  block_write(TESTS, tests(int'(param("level_enable")), 4'hF, 4'hF, int'(param("min_detectors"))));
  block_write(MIN_EXCESS, 32'(param("min_excess")));
  block_write(HOLDOFF, 32'(param("holdoff")));
  if (params.exists("k2")) begin
    for (int level = 0; level < NumLevels; level++) block_write(K2(level), 32'(param("k2")));
  end
  block_write(BLOCK_COMMIT, 1);
endtask

// Power on, settings, acquisition with random backpressure on every instance
// once its buffer is rebuilt, and the block enabled at the planned edge
task automatic start_run();
  power_on();
  if (params.exists("wrap_offset")) begin
    fork
      time_set_wrap_at(0, param("trigger_at"), int'(param("wrap_offset")), 24'(param("wrap_stime")));
      time_set_wrap_at(1, param("trigger_at"), int'(param("wrap_offset")), 24'(param("wrap_stime")));
      time_set_wrap_at(2, param("trigger_at"), int'(param("wrap_offset")), 24'(param("wrap_stime")));
      time_set_wrap_at(3, param("trigger_at"), int'(param("wrap_offset")), 24'(param("wrap_stime")));
    join
  end
  configure_block();
  if (params.exists("normal_deadtime")) begin
    all_write(NORMAL_DEADTIME, 32'(param("normal_deadtime")));
    all_write(COMMIT, 1);
  end
  fork
    wait_instance_status(0, StatusBufferReady, 6_000);
    wait_instance_status(1, StatusBufferReady, 6_000);
    wait_instance_status(2, StatusBufferReady, 6_000);
    wait_instance_status(3, StatusBufferReady, 6_000);
  join
  fork
    start_instance(0);
    start_instance(1);
    start_instance(2);
    start_instance(3);
  join
  for (int index = 0; index < NumInstances; index++) begin
    sink_random(index, int'(param("ready_percent")));
  end
  wait_until(param("enable_at"));
  block_write(BLOCK_CTRL, BLOCK_ENABLE);
endtask

// end of test

task automatic wait_streams_idle(input longint quiet_cycles, input longint limit);
  longint unsigned start;
  longint quiet;
  for (int index = 0; index < NumInstances; index++) sink_always_ready(index);
  start = cycle;
  quiet = 0;
  while (quiet < quiet_cycles) begin
    @(posedge clk);
    quiet = (tvalid & rst_n) != 0 ? 0 : quiet + 1;
    if (cycle % 1024 == 0) kick();
    if (cycle - start > limit) begin
      fail($sformatf("streams still busy after %0d cycles", limit));
      return;
    end
  end
endtask

// FLUX, LOST, SENT and RESIDENT of every channel of one instance, for the model
task automatic read_groups(input int index);
  logic [31:0] flux, lost, sent, resident;
  longint unsigned setup_edge, done_edge;
  for (int channel = 0; channel < NumChannels; channel++) begin
    inst_read(index, FLUX(channel), flux);
    setup_edge = apb[index].setup_cycle;
    done_edge  = apb[index].done_cycle;
    inst_read(index, LOST(channel), lost);
    inst_read(index, SENT(channel), sent);
    inst_read(index, RESIDENT(channel), resident);
    $fdisplay(reads_log[index], "%0d %0d %0d %0d %0d %0d %0d", done_edge, setup_edge, channel, flux,
              lost, sent, resident);
    if (flux - lost - resident != sent) begin
      fail($sformatf("instance %0d channel %0d: FLUX %0d - LOST %0d - RESIDENT %0d != SENT %0d",
                     index, channel, flux, lost, resident, sent));
    end
  end
endtask

// Block state after the run, for the block model
task automatic read_block_state();
  logic [31:0] value;
  block_read(BLOCK_STATUS, value);
  block_read(BIN_NUMBER, value);
  block_read(INST_STATE, value);
  block_read(TRIGGERS, value);
  block_read(SATURATED_BINS, value);
  block_read(REC_BIN, value);
  block_read(REC_INFO, value);
  for (int index = 0; index < NumInstances; index++) begin
    block_read(REC_S(index), value);
    block_read(REC_B(index), value);
  end
  block_read(BLOCK_IRQ_STATUS, value);
endtask

// BURST_COUNT, ERROR_COUNTS and PPS_PERIOD of one instance, checked by the models
task automatic read_time_state(input int index);
  logic [31:0] value;
  inst_read(index, BURST_COUNT, value);
  inst_read(index, ERROR_COUNTS, value);
  inst_read(index, PPS_PERIOD, value);
endtask

task automatic finish_test();
  int total;
  wait_streams_idle(256, 200_000);
  fork
    if (rst_n[0]) read_groups(0);
    if (rst_n[1]) read_groups(1);
    if (rst_n[2]) read_groups(2);
    if (rst_n[3]) read_groups(3);
  join
  fork
    if (rst_n[0]) read_time_state(0);
    if (rst_n[1]) read_time_state(1);
    if (rst_n[2]) read_time_state(2);
    if (rst_n[3]) read_time_state(3);
  join
  repeat (2) @(posedge clk);
  end_feed_logs();
  total = errors + sink_errors() + model_errors();
  $display("tb: %0d, %0d, %0d and %0d packets, %0d cycles", g_inst[0].u_sink.packets,
           g_inst[1].u_sink.packets, g_inst[2].u_sink.packets, g_inst[3].u_sink.packets, cycle);
  for (int index = 0; index < NumInstances; index++) begin
    $fclose(inputs_log[index]);
    $fclose(packets_log[index]);
    $fclose(reads_log[index]);
    $fclose(feed_log[index]);
  end
  $fclose(block_log);
  if (total == 0) $display("TEST PASSED");
  else $display("TEST FAILED: %0d errors", total);
  $finish;
endtask
