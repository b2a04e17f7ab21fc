// Flight-procedure tasks, included in the testbench scope

function automatic void fail(input string message);
  $error("%s (test %s, seed %0d, cycle %0d)", message, test_name, seed, cycle);
  errors++;
endfunction

function automatic void note(input string message);
  $display("tb: cycle %0d: %s", cycle, message);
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

// Wait until the edge at which lanes without skew capture slot 0 of the
// given sample period.
task automatic wait_sample(input longint period);
  if (longint'(cycle) > 4 * period) begin
    fail($sformatf("wait_sample: period %0d has already passed", period));
    return;
  end
  while (longint'(cycle) < 4 * period) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  kick();
endtask

task automatic wait_packets(input longint count, input longint limit);
  longint unsigned start;
  start = cycle;
  while (u_sink.packets < count) begin
    @(posedge clk);
    if (cycle - start > limit) begin
      fail($sformatf("only %0d of %0d packets arrived in %0d cycles", u_sink.packets, count, limit
           ));
      return;
    end
  end
endtask

// Wait until the stream has been idle for quiet_cycles with the sink ready.
task automatic wait_stream_idle(input longint quiet_cycles, input longint limit);
  longint unsigned start;
  longint quiet;
  start = cycle;
  quiet = 0;
  u_sink.always_ready();
  while (quiet < quiet_cycles) begin
    @(posedge clk);
    quiet = tvalid ? 0 : quiet + 1;
    if (cycle % 1024 == 0) kick();
    if (cycle - start > limit) begin
      fail($sformatf("stream still busy after %0d cycles", limit));
      return;
    end
  end
endtask

// reset

// Assert rst_n mid-cycle, hold it, and release it mid-cycle so that the
// first edge that sees it high is a multiple of four plus release_phase.
// Between two edges the cycle count already holds the index of the next edge,
// which is the edge logged.
task automatic reset_dut(input int hold_cycles, input int release_phase);
  @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b0;
  $fdisplay(inputs_log, "%0d RESET_ASSERT", cycle);
  repeat (hold_cycles) @(posedge clk);
  while (((cycle + 1) & 3) != longint'(release_phase & 3)) @(posedge clk);
  #(ClockPeriod / 4);
  rst_n = 1'b1;
  $fdisplay(inputs_log, "%0d RESET_RELEASE", cycle);
  last_reset_release = cycle;
  forget_configuration();
  reset_stream_state();
  kick();
endtask

// Change one lane's skew in mid-cycle. The ADC model applies it from the next
// edge on, so the first capture edge with the new skew is the one after that,
// which is the edge logged.
task automatic change_lane_skew(input int lane, input int cycles);
  @(posedge clk);
  #(ClockPeriod / 4);
  u_adc.set_skew(lane, cycles);
  $fdisplay(inputs_log, "%0d SKEW %0d %0d", cycle + 1, lane, cycles);
  kick();
endtask

// adc_valid low on one lane for `length` capture edges from edge `start`,
// which must still lie ahead; a lane keeps one gap at a time
function automatic void lane_gap(input int lane, input longint start, input longint length);
  if (longint'(cycle) >= start) begin
    fail($sformatf("lane_gap: edge %0d has already passed", start));
    return;
  end
  u_adc.set_gap(lane, start, length);
  $fdisplay(inputs_log, "%0d GAP %0d %0d", start, lane, length);
endfunction

// time inputs

task automatic pps_pulse(input int high_cycles = 100);
  u_time.pps_pulse(high_cycles);
  kick();
endtask

task automatic utc_send(input logic [31:0] word);
  u_time.utc_send(word);
  kick();
endtask

// One cycle of burst_trigger, as the burst trigger block sends it, captured at
// the next edge. The monitor at the port logs it.
longint unsigned last_burst_edge;

task automatic burst_send(input int unsigned number, input int unsigned level,
                          input int unsigned range_index, input int unsigned instances);
  burst_pulses(1, 8'(number), 4'(level), 2'(range_index), 4'(instances), last_burst_edge);
endtask

// sink modes, logged so the model can replay the departures

function automatic void sink_always_ready();
  u_sink.always_ready();
  $fdisplay(inputs_log, "%0d SINK always", cycle);
endfunction

function automatic void sink_random(input int unsigned percent);
  u_sink.random_ready(percent);
  $fdisplay(inputs_log, "%0d SINK random %0d", cycle, percent);
endfunction

function automatic void sink_stalls(input longint stall_length, input longint run_length);
  u_sink.stalls(stall_length, run_length);
  $fdisplay(inputs_log, "%0d SINK stalls %0d %0d", cycle, stall_length, run_length);
endfunction

// accept count more packets, then stall
function automatic void sink_release_packets(input longint count);
  u_sink.release_packets(count);
  $fdisplay(inputs_log, "%0d SINK packets %0d", cycle, count);
endfunction

function automatic void sink_never_ready();
  u_sink.never_ready();
  $fdisplay(inputs_log, "%0d SINK never", cycle);
endfunction

// budget and watchdog

function automatic void set_cycle_budget(input longint cycles);
  cycle_budget = cycles;
endfunction

function automatic void set_stall_limit(input longint cycles);
  stall_limit = cycles;
endfunction

// register polling

task automatic wait_status(input int bit_index, input bit value, input longint limit);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    apb_read(STATUS, status);
    if (status[bit_index] == value) return;
    if (cycle - start > limit) begin
      fail($sformatf("STATUS bit %0d not %0d after %0d cycles", bit_index, value, limit));
      return;
    end
    wait_cycles(16);
  end
endtask

task automatic wait_commit_done(input longint limit);
  logic [31:0] pending;
  longint unsigned start;
  start = cycle;
  forever begin
    apb_read(COMMIT_PENDING, pending);
    if (pending[15:0] == 0) return;
    if (cycle - start > limit) begin
      fail($sformatf("COMMIT_PENDING still %04h after %0d cycles", pending[15:0], limit));
      return;
    end
    wait_cycles(16);
  end
endtask

// bring-up

// Reset and wait for lock and the rebuilt buffer.
task automatic bring_up(input int release_phase = 0);
  reset_dut(16, release_phase);
  wait_status(StatusLocked, 1'b1, 2_000);
  wait_status(StatusBufferReady, 1'b1, 6_000);
endtask

task automatic commit_and_wait();
  apb_write(COMMIT, 1);
  wait_commit_done(20_000);
endtask

task automatic start_acquisition();
  apb_write(CTRL, ACQ_EN);
endtask

task automatic stop_acquisition();
  apb_write(CTRL, 32'h0);
endtask

task automatic set_all_thresholds(input int lo, input int hi);
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_THR(channel), thr(lo, hi));
  end
endtask

// stream views since the last reset

typedef struct {
  longint unsigned last_cycle;
  logic [31:0] header;
  logic [31:0] body;
} event_t;

function automatic void events_of(input int channel, ref event_t found[$]);
  found.delete();
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle >= last_reset_release &&
        u_sink.received[index].words.size() == 2 &&
        is_event_packet(
            u_sink.received[index].words[0]
        ) && (channel < 0 || event_channel(
            u_sink.received[index].words[0]
        ) == channel)) begin
      found.push_back('{u_sink.received[index].last_cycle, u_sink.received[index].words[0],
                      u_sink.received[index].words[1]});
    end
  end
endfunction

// indices into the sink's packet list
function automatic void packets_of_type(input logic [2:0] kind, ref int found[$]);
  found.delete();
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle >= last_reset_release && !is_event_packet(
            u_sink.received[index].words[0]
        ) && packet_type(
            u_sink.received[index].words[0]
        ) == kind) begin
      found.push_back(index);
    end
  end
endfunction

function automatic logic [31:0] packet_word(input int index, input int word);
  if (word >= u_sink.received[index].words.size()) return 'x;
  return u_sink.received[index].words[word];
endfunction

function automatic void expect_count(input string what, input longint seen, input longint expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endfunction

function automatic void expect_flag(input string what, input bit seen, input bit expected);
  if (seen != expected) fail($sformatf("%s: %0d, expected %0d", what, seen, expected));
endfunction

task automatic read_counter(input addr_t addr, output logic [31:0] value);
  apb_read(addr, value);
endtask

// burst trigger input

// One trigger a cycle for `cycles` cycles from the next edge on, the number
// counting up from `number`. first_edge is the first edge that samples one.
task automatic burst_pulses(input int cycles, input logic [7:0] number, input logic [3:0] level,
                            input logic [1:0] range_index, input logic [3:0] instances,
                            output longint unsigned first_edge);
  @(posedge clk);
  first_edge = cycle + 1;
  for (int index = 0; index < cycles; index++) begin
    burst_trigger <= '{
        valid: 1'b1,
        number: number + 8'(index),
        level: level,
        range_index: range_index,
        instances: instances
    };
    @(posedge clk);
  end
  burst_trigger <= '0;
  kick();
endtask
