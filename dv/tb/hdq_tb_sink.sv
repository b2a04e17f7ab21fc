// AXI4-Stream sink with seeded backpressure, protocol checks and packet log
module hdq_tb_sink
  import hdq_tb_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  longint unsigned        cycle,
    input  int                     log_file,
    input  logic            [31:0] tdata,
    input  logic                   tvalid,
    input  logic                   tlast,
    output logic                   tready
);
  timeunit 1ns; timeprecision 1ps;

  typedef enum int {
    ReadyAlways,
    ReadyRandom,
    ReadyStalls,
    ReadyNever,
    ReadyPackets
  } ready_mode_e;

  localparam int MaxPacketWords = 1024;

  ready_mode_e mode;
  int unsigned rng;
  int unsigned ready_percent;
  longint stall_cycles;
  longint run_cycles;
  longint phase_left;
  bit in_stall;
  longint packets_left;

  logic [31:0] words[$];
  longint unsigned first_cycle;
  longint unsigned beats;
  longint unsigned packets;
  int errors;

  // packets seen, for the checks in the testbench
  typedef struct {
    longint unsigned first_cycle;
    longint unsigned last_cycle;
    logic [31:0] words[$];
  } packet_t;
  packet_t received[$];

  initial begin
    mode = ReadyAlways;
    rng = 1;
    ready_percent = 100;
    stall_cycles = 0;
    run_cycles = 0;
    phase_left = 0;
    in_stall = 0;
    packets_left = 0;
    beats = 0;
    packets = 0;
    errors = 0;
    tready = 1'b0;
  end

  function automatic void set_seed(input int unsigned seed);
    rng = seed_state(seed, 32'h51_4e4b);
  endfunction

  function automatic void always_ready();
    mode = ReadyAlways;
  endfunction

  function automatic bit stalling();
    return mode == ReadyStalls;
  endfunction

  function automatic void never_ready();
    mode = ReadyNever;
  endfunction

  // ready until count more packets have ended, then never
  function automatic void release_packets(input longint count);
    mode = ReadyPackets;
    packets_left = count;
  endfunction

  function automatic void random_ready(input int unsigned percent);
    mode = ReadyRandom;
    ready_percent = percent;
  endfunction

  // alternate stalls of stall_length cycles with runs of run_length cycles
  function automatic void stalls(input longint stall_length, input longint run_length);
    mode = ReadyStalls;
    stall_cycles = stall_length;
    run_cycles = run_length;
    in_stall = 1;
    phase_left = stall_length;
  endfunction

  // ready for the next cycle
  always @(posedge clk) begin
    bit ready;
    rng = xorshift32(rng);
    case (mode)
      ReadyAlways: ready = 1'b1;
      ReadyNever: ready = 1'b0;
      ReadyPackets: begin
        if (tvalid === 1'b1 && tready && tlast === 1'b1 && packets_left > 0) packets_left--;
        ready = packets_left > 0;
      end
      ReadyRandom: ready = (rng % 100) < ready_percent;
      ReadyStalls: begin
        if (phase_left <= 0) begin
          in_stall   = !in_stall;
          phase_left = in_stall ? stall_cycles : run_cycles;
        end
        phase_left--;
        ready = !in_stall;
      end
      default: ready = 1'b1;
    endcase
    tready <= ready;
  end

  // collect beats; a reset drops a partial packet
  always @(posedge clk) begin
    if (!rst_n) words.delete();
    if (rst_n && ($isunknown(tvalid) || (tvalid && $isunknown({tdata, tlast})))) begin
      $error("sink: unknown TVALID, TDATA or TLAST at cycle %0d", cycle);
      errors++;
    end
    if (rst_n && tvalid && tready) begin
      if (words.size() == 0) first_cycle = cycle;
      words.push_back(tdata);
      beats++;
      if (words.size() > MaxPacketWords) begin
        $error("sink: packet longer than %0d words without TLAST", MaxPacketWords);
        errors++;
        words.delete();
      end else if (tlast) begin
        log_packet();
        words.delete();
      end
    end
  end

  function automatic void log_packet();
    packet_t packet;
    string   line;
    packet.first_cycle = first_cycle;
    packet.last_cycle = cycle;
    packet.words = words;
    received.push_back(packet);
    packets++;
    if (log_file != 0) begin
      line = $sformatf("%0d %0d %0d", first_cycle, cycle, words.size());
      foreach (words[index]) line = {line, $sformatf(" %08h", words[index])};
      $fdisplay(log_file, "%s", line);
    end
  endfunction

  // protocol
  property p_valid_holds;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid;
  endproperty
  property p_data_stable;
    @(posedge clk) disable iff (!rst_n) tvalid && !tready |=> $stable(
        tdata
    ) && $stable(
        tlast
    );
  endproperty
  // Not checked at the first two edges: a design started from a random state
  // whose internal reset already reads asserted sees no reset edge, so its
  // flops clear only at the first clock edge.
  property p_quiet_in_reset;
    @(posedge clk) disable iff (cycle < 2) !rst_n |-> !tvalid;
  endproperty

  a_valid_holds :
  assert property (p_valid_holds)
  else begin
    $error("sink: TVALID dropped before the handshake at cycle %0d", cycle);
    errors++;
  end

  a_data_stable :
  assert property (p_data_stable)
  else begin
    $error("sink: TDATA or TLAST changed while stalled at cycle %0d", cycle);
    errors++;
  end

  a_quiet_in_reset :
  assert property (p_quiet_in_reset)
  else begin
    $error("sink: TVALID high in reset at cycle %0d", cycle);
    errors++;
  end

endmodule
