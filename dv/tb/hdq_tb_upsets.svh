// Upsets of the event buffer's RAM words and of the configuration copies, included in the
// testbench scope. Every flip is made in the storage of a simulation model, never through a
// port of the design, and is logged where the reference model reads its inputs.

localparam int RamData = 0;
localparam int RamLink = 1;
localparam int RamFree = 2;
localparam int NumRams = 3;
// cycles after a link or free-list flush in which the stream must stand still
localparam int FlushQuietCycles = 16;

string ram_names[NumRams] = '{"data", "link", "free"};

// last write of each RAM, seen at its ports
longint unsigned ram_write_cycle[NumRams];
int unsigned ram_write_addr[NumRams];

// A flip armed on a RAM lands on the word of its next read, in the half cycle before the
// edge that reads it.
bit ram_armed[NumRams];
int ram_armed_bits[NumRams];

// A flip made into a resident word is consumed by the first read of that address.
bit ram_watching[NumRams];
int unsigned ram_watch_addr[NumRams];

// consumption of the last flip of each RAM
longint unsigned ram_consumed_cycle[NumRams];
int unsigned ram_consumed_count[NumRams];

// stream state after a flush by a link or free-list error
longint unsigned stream_check_edge;

initial begin
  foreach (ram_armed[ram]) begin
    ram_armed[ram] = 1'b0;
    ram_watching[ram] = 1'b0;
    ram_write_cycle[ram] = 0;
    ram_write_addr[ram] = 0;
    ram_consumed_cycle[ram] = 0;
    ram_consumed_count[ram] = 0;
  end
  stream_check_edge = 0;
end

// Bits 3, or 0 and 1, exist in every code word.
function automatic logic [127:0] flip_pattern(input int bits);
  return (bits == 1) ? 128'h8 : 128'h3;
endfunction

// A gate netlist keeps none of the RTL hierarchy that the upsets reach into, so a
// gate-level run of an upset test stops here rather than pass without its upsets.
function automatic void ram_flip(input int ram, input int unsigned addr, input int bits);
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "RAM upsets need the RTL hierarchy, which a gate netlist does not have");
`else
  case (ram)
    RamData: u_dut.u_evbuf.u_data_ram.mem[addr] ^= flip_pattern(bits);
    RamLink: u_dut.u_evbuf.u_link_ram.mem[addr] ^= flip_pattern(bits);
    default: u_dut.u_evbuf.u_free_ram.mem[addr] ^= flip_pattern(bits);
  endcase
`endif
endfunction

function automatic void log_stream_state(input longint unsigned edge_index);
  if (u_sink.words.size() > 0)
    $fdisplay(inputs_log, "%0d STREAM 1 %08h", edge_index, u_sink.words[0]);
  else if (tvalid === 1'b1) $fdisplay(inputs_log, "%0d STREAM 1 %08h", edge_index, tdata);
  else $fdisplay(inputs_log, "%0d STREAM 0 00000000", edge_index);
endfunction

// Port activity of one RAM, seen half a cycle before the edge that acts on it. The cycle
// count already holds that edge.
function automatic void ram_port(input int ram, input logic ce, input logic we,
                                 input int unsigned addr);
  if (!rst_n || ce !== 1'b1) return;
  if (we) begin
    if (ram_watching[ram] && addr == ram_watch_addr[ram]) begin
      fail($sformatf("the %s word at %0d was written again before it was read", ram_names[ram], addr
           ));
      ram_watching[ram] = 1'b0;
    end
    ram_write_cycle[ram] = cycle;
    ram_write_addr[ram]  = addr;
    return;
  end
  if (ram_armed[ram]) begin
    ram_flip(ram, addr, ram_armed_bits[ram]);
    ram_armed[ram] = 1'b0;
    $fdisplay(inputs_log, "%0d ECC %s %0d %0d", cycle, ram_names[ram], ram_armed_bits[ram], addr);
    consumed(ram, addr);
  end else if (ram_watching[ram] && addr == ram_watch_addr[ram]) begin
    ram_watching[ram] = 1'b0;
    consumed(ram, addr);
  end
endfunction

function automatic void consumed(input int ram, input int unsigned addr);
  $fdisplay(inputs_log, "%0d ECC_READ %s %0d", cycle, ram_names[ram], addr);
  ram_consumed_cycle[ram] = cycle;
  ram_consumed_count[ram]++;
  if (ram != RamData && ram_armed_bits[ram] == 2) begin
    log_stream_state(cycle);
    stream_check_edge = cycle + FlushQuietCycles;
  end
endfunction

always @(negedge clk) begin
`ifndef HDQ_GATE_LEVEL
  ram_port(RamData, u_dut.u_evbuf.u_data_ram.ce, u_dut.u_evbuf.u_data_ram.we,
           int'(u_dut.u_evbuf.u_data_ram.addr));
  ram_port(RamLink, u_dut.u_evbuf.u_link_ram.ce, u_dut.u_evbuf.u_link_ram.we,
           int'(u_dut.u_evbuf.u_link_ram.addr));
  ram_port(RamFree, u_dut.u_evbuf.u_free_ram.ce, u_dut.u_evbuf.u_free_ram.we,
           int'(u_dut.u_evbuf.u_free_ram.addr));
`endif
  // a second look at the stream, which the model compares with the first
  if (stream_check_edge != 0 && cycle == stream_check_edge) begin
    log_stream_state(cycle);
    stream_check_edge = 0;
  end
end

// Flip bits of the word that the RAM reads next.
function automatic void arm_ram_flip(input int ram, input int bits);
  ram_armed[ram] = 1'b1;
  ram_armed_bits[ram] = bits;
endfunction

// Flip bits of the word last written, which must stay resident until it is read.
task automatic flip_last_written(input int ram, input int bits);
  @(negedge clk);
  ram_flip(ram, ram_write_addr[ram], bits);
  ram_armed_bits[ram] = bits;
  ram_watching[ram]   = 1'b1;
  ram_watch_addr[ram] = ram_write_addr[ram];
  $fdisplay(inputs_log, "%0d ECC %s %0d %0d %0d", cycle, ram_names[ram], bits, ram_write_addr[ram],
            ram_write_cycle[ram]);
endtask

// Wait until the last flip of a RAM has been read, the count-th read of a flip on it.
task automatic wait_consumed(input int ram, input int unsigned count, input longint limit);
  longint unsigned start;
  start = cycle;
  while (ram_consumed_count[ram] < count) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
    if (cycle - start > limit) begin
      fail($sformatf("the %s flip was not read within %0d cycles", ram_names[ram], limit));
      ram_armed[ram] = 1'b0;
      ram_watching[ram] = 1'b0;
      return;
    end
  end
  kick();
endtask

// Configuration words whose copies the tests upset
localparam int UpsetShadowDeadtime = 0;
localparam int UpsetShadowShare = 1;
localparam int UpsetShadowThreshold9 = 2;
localparam int UpsetPendingDeadtime = 3;
localparam int UpsetPendingThreshold9 = 4;
localparam int UpsetActiveChannel9 = 5;
localparam int UpsetActiveSystem = 6;
localparam int UpsetIrqMask = 7;

string upset_names[8] = '{
    "shadow NORMAL_DEADTIME",
    "shadow SHARE",
    "shadow CH_THR(9)",
    "pending NORMAL_DEADTIME",
    "pending CH_THR(9)",
    "active channel 9",
    "active system",
    "IRQ_MASK"
};

// Flip one bit of one copy, half a cycle before an edge, as an upset of its flop. The write is
// nonblocking, which keeps the readers of the copies out of Verilator's active region. A blocking
// write from a test process has it evaluate them again at every edge and delay.
`define FLIP_COPY_BIT(STORE) STORE.copies[copy][bit_index] <= !STORE.copies[copy][bit_index];

task automatic flip_config_copy(input int word, input int copy, input int bit_index);
  @(negedge clk);
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "configuration upsets need the RTL hierarchy, which a gate netlist does not have");
`else
  case (word)
    UpsetShadowDeadtime:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_shadow_global[0].u_word)
    UpsetShadowShare:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_shadow_global[13].u_word)
    UpsetShadowThreshold9:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_shadow_channel[9].g_word[0].u_word)
    UpsetPendingDeadtime:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_pending_lane[0].u_word)
    UpsetPendingThreshold9:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_pending_channel[9].g_word[0].u_word)
    UpsetActiveChannel9:
    `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.g_active_channel[9].u_word)
    UpsetActiveSystem: `FLIP_COPY_BIT(u_dut.u_ctrl.u_config.u_active_system)
    default: `FLIP_COPY_BIT(u_dut.u_ctrl.u_irq.u_mask)
  endcase
`endif
  $fdisplay(inputs_log, "%0d UPSET %0d %0d %0d", cycle, word, copy, bit_index);
  note($sformatf("upset of copy %0d bit %0d of the %s word", copy, bit_index, upset_names[word]));
endtask

`undef FLIP_COPY_BIT

// Spectrum bank words. A flipped word counts as consumed once it is written again, and every
// read of it before that is logged.
localparam int SpecLanes = 4;
localparam int SpecBanks = 2;
localparam int SpecCodeBits = 39;

bit spec_flipped[SpecLanes][SpecBanks][int unsigned];
int unsigned spec_flip_reads;

initial spec_flip_reads = 0;

function automatic logic [SpecCodeBits-1:0] spec_flip_pattern(input int bits);
  return (bits == 1) ? 39'h8 : 39'h3;
endfunction

function automatic void spec_bank_flip(input int lane, input int bank, input int unsigned addr,
                                       input logic [SpecCodeBits-1:0] pattern);
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "spectrum bank upsets need the RTL hierarchy, which a gate netlist does not have");
`else
  case ({
    2'(lane), 1'(bank)
  })
    3'd0: u_dut.u_spectra.g_lane[0].u_lane.g_bank[0].u_ram.mem[addr] ^= pattern;
    3'd1: u_dut.u_spectra.g_lane[0].u_lane.g_bank[1].u_ram.mem[addr] ^= pattern;
    3'd2: u_dut.u_spectra.g_lane[1].u_lane.g_bank[0].u_ram.mem[addr] ^= pattern;
    3'd3: u_dut.u_spectra.g_lane[1].u_lane.g_bank[1].u_ram.mem[addr] ^= pattern;
    3'd4: u_dut.u_spectra.g_lane[2].u_lane.g_bank[0].u_ram.mem[addr] ^= pattern;
    3'd5: u_dut.u_spectra.g_lane[2].u_lane.g_bank[1].u_ram.mem[addr] ^= pattern;
    3'd6: u_dut.u_spectra.g_lane[3].u_lane.g_bank[0].u_ram.mem[addr] ^= pattern;
    default: u_dut.u_spectra.g_lane[3].u_lane.g_bank[1].u_ram.mem[addr] ^= pattern;
  endcase
`endif
endfunction

// Flip the given bits of one bin of a channel's spectrum in one bank, now. The flip lands
// before the next edge, which names its cycle. Call it between an edge and the negative edge
// after it, so that the read monitor below sees the flip of a word read at the next edge.
function automatic void flip_spectrum_now(input int channel, input int bank, input int bin,
                                          input logic [SpecCodeBits-1:0] pattern);
  int lane;
  int unsigned addr;
  lane = channel / 4;
  addr = 512 * (channel % 4) + bin;
  spec_bank_flip(lane, bank, addr, pattern);
  spec_flipped[lane][bank][addr] = 1'b1;
  $fdisplay(inputs_log, "%0d SPEC_ECC %0d %0d %0d %0d %0h", cycle, lane, bank, $countones(pattern),
            addr, pattern);
  note($sformatf("%0d-bit flip (%0h) of bin %0d of channel %0d in bank %0d", $countones(pattern),
                 pattern, bin, channel, bank));
endfunction

// Flip bits of one bin of a channel's spectrum in one bank, a quarter cycle after an edge.
task automatic flip_spectrum_bits(input int channel, input int bank, input int bin,
                                  input logic [SpecCodeBits-1:0] pattern);
  @(posedge clk);
  #(ClockPeriod / 4);
  flip_spectrum_now(channel, bank, bin, pattern);
endtask

task automatic flip_spectrum_bin(input int channel, input int bank, input int bin, input int bits);
  flip_spectrum_bits(channel, bank, bin, spec_flip_pattern(bits));
endtask

function automatic void spec_bank_port(input int lane, input int bank, input logic ce,
                                       input logic we, input int unsigned addr);
  if (!rst_n || ce !== 1'b1 || !spec_flipped[lane][bank].exists(addr)) return;
  if (we) begin
    spec_flipped[lane][bank].delete(addr);
  end else begin
    $fdisplay(inputs_log, "%0d SPEC_ECC_READ %0d %0d %0d", cycle, lane, bank, addr);
    spec_flip_reads++;
  end
endfunction

`ifndef HDQ_GATE_LEVEL
for (genvar lane = 0; lane < SpecLanes; lane++) begin : g_spec_lane
  for (genvar bank = 0; bank < SpecBanks; bank++) begin : g_spec_bank
    always @(negedge clk) begin
      spec_bank_port(lane, bank, u_dut.u_spectra.g_lane[lane].u_lane.g_bank[bank].u_ram.ce,
                     u_dut.u_spectra.g_lane[lane].u_lane.g_bank[bank].u_ram.we,
                     int'(u_dut.u_spectra.g_lane[lane].u_lane.g_bank[bank].u_ram.addr));
    end
  end
end
`endif

// Accumulation holding registers of one lane: a report waiting for its slot's bank read
typedef struct {
  logic [3:0] held;
  logic [3:0] bank;
  logic [3:0][8:0] bin;
} spec_held_t;

// The bank that the spectra unit accumulates into
function automatic logic spec_acc_bank();
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "the spectrum bank select needs the RTL hierarchy");
  return 1'b0;
`else
  return u_dut.u_spectra.acc_bank;
`endif
endfunction

function automatic spec_held_t spec_lane_held(input int lane);
  spec_held_t view;
`ifdef HDQ_GATE_LEVEL
  $fatal(1, "the spectrum holding registers need the RTL hierarchy");
`else
  case (lane)
    0: view = '{u_dut.u_spectra.g_lane[0].u_lane.held, u_dut.u_spectra.g_lane[0].u_lane.held_bank,
                u_dut.u_spectra.g_lane[0].u_lane.held_bin};
    1: view = '{u_dut.u_spectra.g_lane[1].u_lane.held, u_dut.u_spectra.g_lane[1].u_lane.held_bank,
                u_dut.u_spectra.g_lane[1].u_lane.held_bin};
    2: view = '{u_dut.u_spectra.g_lane[2].u_lane.held, u_dut.u_spectra.g_lane[2].u_lane.held_bank,
                u_dut.u_spectra.g_lane[2].u_lane.held_bin};
    default:
    view = '{u_dut.u_spectra.g_lane[3].u_lane.held, u_dut.u_spectra.g_lane[3].u_lane.held_bank,
             u_dut.u_spectra.g_lane[3].u_lane.held_bin};
  endcase
`endif
  return view;
endfunction
