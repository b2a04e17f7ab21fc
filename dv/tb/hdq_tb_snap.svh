// Waveform snapshot procedures and stream views, included in the testbench scope

typedef struct {
  longint unsigned first_cycle;
  longint unsigned last_cycle;
  int source;
  int tap;
  int capture;
  int channel;
  int number;
  int opener;
  int burst_number;
  longint unsigned reference;
  int length;
  int pre_used;
  logic [31:0] status;
  logic [15:0] samples[$];
} waveform_t;

function automatic waveform_t decode_waveform(input int index);
  waveform_t wave;
  logic [31:0] words[$];
  words = u_sink.received[index].words;
  wave.first_cycle = u_sink.received[index].first_cycle;
  wave.last_cycle = u_sink.received[index].last_cycle;
  wave.source = wave_source(words[0]);
  wave.tap = wave_tap(words[0]);
  wave.capture = wave_capture(words[0]);
  wave.channel = wave_channel(words[0]);
  wave.number = int'(wave_sequence(words[0]));
  wave.opener = int'(words[1][19:16]);
  wave.burst_number = int'(words[1][27:20]);
  wave.reference = wave_reference(words[1], words[2]);
  wave.length = wave_length(words[3]);
  wave.pre_used = wave_pre_used(words[3]);
  wave.status = words[words.size()-1];
  for (int word = WaveHeadWords; word < words.size() - 1; word++) begin
    wave.samples.push_back(words[word][15:0]);
    wave.samples.push_back(words[word][31:16]);
  end
  return wave;
endfunction

// Whole waveform packets since the last reset
function automatic void waveforms_of(ref waveform_t found[$]);
  found.delete();
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].last_cycle >= last_reset_release &&
        u_sink.received[index].words.size() > WaveHeadWords &&
        is_wave_packet(u_sink.received[index].words[0])) begin
      found.push_back(decode_waveform(index));
    end
  end
endfunction

function automatic int waveform_count();
  waveform_t found[$];
  waveforms_of(found);
  return found.size();
endfunction

// Wait until count waveform packets have arrived since the last reset.
task automatic wait_waveforms(input int count, input longint limit, input string what);
  longint unsigned start;
  start = cycle;
  while (waveform_count() < count) begin
    repeat (16) @(posedge clk);
    kick();
    if (cycle - start > limit) begin
      fail($sformatf("%s: %0d of %0d waveform packets after %0d cycles", what, waveform_count(),
                     count, limit));
      return;
    end
  end
endtask

// settings

task automatic snap_capture_set(input int capture, input int channel, input bit enable);
  apb_write(SNAP_CAPTURE(capture), snap_capture(channel, enable));
endtask

// Capture channels, mode, tap and record shape in one go; the COMMIT is left to the caller.
task automatic snap_configure(input int mode, input int tap, input logic [15:0] trig_mask,
                              input int prescale, input int pre, input int length,
                              input bit burst = 1'b0);
  apb_write(SNAP_CTRL, snap_ctrl(mode, tap, burst));
  apb_write(SNAP_TRIG_MASK, 32'(trig_mask));
  apb_write(SNAP_PRESCALE, 32'(prescale));
  apb_write(SNAP_PRE, 32'(pre));
  apb_write(SNAP_LENGTH, 32'(length));
endtask

// The commit of snapshot settings and lane settings together, waiting for every channel.
task automatic snap_commit();
  commit_and_wait();
endtask

// commands, as flight software writes them

task automatic snap_arm();
  apb_write(CMD, SNAP_ARM);
endtask

task automatic snap_force();
  apb_write(CMD, SNAP_FORCE);
endtask

task automatic snap_abort();
  apb_write(CMD, SNAP_ABORT);
endtask

// Edges from the call of a register write to its completion, measured once on a read of ID
int apb_write_latency = 0;

task automatic measure_apb_latency();
  logic [31:0] value;
  longint unsigned called;
  @(posedge clk);
  called = cycle;
  apb_read(ID, value);
  apb_write_latency = int'(apb_last_cycle - called);
endtask

// A register write that completes at edge `done`, which must lie far enough ahead.
task automatic apb_write_done_at(input addr_t addr, input logic [31:0] data,
                                 input longint unsigned done);
  if (apb_write_latency == 0) measure_apb_latency();
  @(posedge clk);
  while (cycle + longint'(apb_write_latency) < done) @(posedge clk);
  apb_write(addr, data);
  if (apb_last_cycle != done) begin
    fail($sformatf("write to %s completed at edge %0d, meant for %0d", reg_name(addr),
                   apb_last_cycle, done));
  end
endtask

// A register write whose setup phase is sampled at edge `setup`, which must lie ahead.
task automatic apb_write_setup_at(input addr_t addr, input logic [31:0] data,
                                  input longint unsigned setup);
  @(posedge clk);
  while (cycle + 2 < setup) @(posedge clk);
  apb_write(addr, data);
  if (apb_setup_cycle != setup) begin
    fail($sformatf("write to %s had its setup at edge %0d, meant for %0d", reg_name(addr),
                   apb_setup_cycle, setup));
  end
endtask

// A COMMIT, at once or with its setup at edge `setup`, and its wait states:
// 64 when its shadow SNAP_PRESCALE differs from the active one, else one.
localparam int PrescaleCommitWaits = 64;

task automatic commit_checking_waits(input longint unsigned setup = 0);
  bit changed;
  changed = shadow_value(SNAP_PRESCALE) != committed_value(SNAP_PRESCALE);
  if (setup == 0) apb_write(COMMIT, 1);
  else apb_write_setup_at(COMMIT, 1, setup);
  expect_count($sformatf("wait states of the COMMIT completing at edge %0d%s", apb_last_cycle,
                         changed ? ", which changes SNAP_PRESCALE" : ""),
               longint'(apb_last_cycle - apb_setup_cycle) - 1, changed ? PrescaleCommitWaits : 1);
endtask

task automatic wait_snap_status(input int bit_index, input bit value, input longint limit);
  wait_status(bit_index, value, limit);
endtask

// Wait until the unit is idle or armed with no record held.
task automatic wait_snap_quiet(input longint limit);
  logic [31:0] status;
  longint unsigned start;
  start = cycle;
  forever begin
    apb_read(STATUS, status);
    if (!status[StatusSnapFilling] && !status[StatusSnapSending]) return;
    if (cycle - start > limit) begin
      fail($sformatf("snapshot unit still busy (STATUS %08h) after %0d cycles", status, limit));
      return;
    end
    wait_cycles(64);
  end
endtask

// Upsets of snapshot ring words. The flip lands before the next edge, which names its
// cycle, and only the ring's array is touched.
localparam int RingCodeBits = 39;
localparam int RingRegionWords = 512;

function automatic logic [RingCodeBits-1:0] ring_flip_pattern(input int bits);
  return (bits == 1) ? 39'h8 : 39'h3;
endfunction

task automatic flip_ring_word(input int capture, input int word,
                              input logic [RingCodeBits-1:0] pattern);
  int unsigned addr;
  @(posedge clk);
  #(ClockPeriod / 4);
  addr = RingRegionWords * capture + word % RingRegionWords;
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "ring upsets need the RTL hierarchy, which a gate netlist does not have");
`else
  u_dut.u_snap.u_ram.mem[addr] ^= pattern;
`endif
  $fdisplay(inputs_log, "%0d SNAP_ECC %0d %0d %0h", cycle, $countones(pattern), addr, pattern);
  note($sformatf("%0d-bit flip (%0h) of ring word %0d", $countones(pattern), pattern, addr));
endtask

// Ring word of record sample `index` of capture channel `capture`, for a record whose first
// sample has ring count `first`.
function automatic int ring_word_of(input int capture, input longint first, input int index);
  return RingRegionWords * capture + int'(((first >> 1) + index / 2) % RingRegionWords);
endfunction

// checks on the stream, beside the model's word-by-word comparison

function automatic void expect_waveform(input string what, input waveform_t wave,
                                        input int source, input int tap, input int capture,
                                        input int channel, input int length, input int pre);
  expect_count({what, " source"}, wave.source, source);
  expect_count({what, " tap"}, wave.tap, tap);
  expect_count({what, " capture channel"}, wave.capture, capture);
  expect_count({what, " channel"}, wave.channel, channel);
  expect_count({what, " LENGTH"}, wave.length, length);
  if (wave.pre_used != pre && wave.pre_used != pre + 1) begin
    fail($sformatf("%s: PRE used %0d with PRE %0d", what, wave.pre_used, pre));
  end
  expect_count({what, " samples"}, wave.samples.size(), length);
endfunction
