// Functional coverage at the ports of hdq_top: stream packets, events, APB outcomes, interrupts
module hdq_tb_cover
  import hdq_regs_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pwrite,
    input logic [11:0] paddr,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb,
    input logic [31:0] prdata,
    input logic        pready,
    input logic        pslverr,
    input logic [31:0] tdata,
    input logic        tvalid,
    input logic        tready,
    input logic        tlast,
    input logic        irq
);
  timeunit 1ns; timeprecision 1ps;

  typedef enum logic [2:0] {
    KindEvent,
    KindCarry,
    KindPps,
    KindUtc,
    KindEng,
    KindSpec,
    KindUnknown
  } packet_kind_e;

  typedef enum logic [1:0] {
    WordFirst,
    WordBody,
    WordLast
  } word_position_e;

  typedef enum logic [3:0] {
    RegionUnaligned,
    RegionUnmapped,
    RegionReadOnly,
    RegionCounter,
    RegionWriteOnly,
    RegionCommand,
    RegionClear,
    RegionPlain,
    RegionRanged,
    RegionPair
  } region_e;

  typedef enum logic [4:0] {
    AccessRead,
    AccessReadCounter,
    AccessReadWriteOnly,
    AccessWrite,
    AccessWritePartial,
    AccessWriteRanged,
    AccessWritePair,
    AccessCommand,
    AccessTimeSet,
    AccessClear,
    AccessReadUnaligned,
    AccessWriteUnaligned,
    AccessReadUnmapped,
    AccessWriteUnmapped,
    AccessWriteReadOnly,
    AccessWriteCounter,
    AccessRefusedRange,
    AccessRefusedPair,
    AccessRefusedTimeSet,
    AccessWrongError,
    AccessMissingError
  } access_e;

  localparam int NumIrqSources = IrqBurst + 1;
  localparam int CarryLoadBit = 25;

  // Register map regions

  function automatic region_e region_of(input logic [11:0] addr);
    logic [5:0] offset;
    if (addr[1:0] != 2'b00) return RegionUnaligned;
    if (addr >= 12'h800) return RegionUnmapped;
    if (addr >= 12'h400) begin
      offset = 6'(addr[5:0]);
      return offset <= 6'h2C ? RegionCounter : RegionUnmapped;
    end
    if (addr >= 12'h300) return RegionUnmapped;
    if (addr >= 12'h100) begin
      case (addr[4:0])
        5'h0C: return RegionRanged;
        5'h00, 5'h04, 5'h08, 5'h10, 5'h14: return RegionPlain;
        default: return RegionUnmapped;
      endcase
    end
    if (addr >= 12'h0E0) return RegionPair;
    case (addr)
      ID, VERSION, STATUS, COMMIT_PENDING, TIME_NOW_HI, TIME_NOW_LO, PPS_PERIOD, ERROR_COUNTS,
          LANE_STATUS, CONFIG_CORRECTIONS, SPEC_OVERRUNS, SPEC_ERRORS, 12'h040, 12'h044, 12'h048,
          12'h04C:
      return RegionReadOnly;
      COMMIT: return RegionWriteOnly;
      CMD: return RegionCommand;
      IRQ_STATUS: return RegionClear;
      CTRL, IRQ_MASK, TIME_LOAD_HI, TIME_LOAD_LO, VETO, CPD_MASK, SHARE, LFSR_SEED, SPEC_CTRL,
          SPEC_MASK:
      return RegionPlain;
      NORMAL_DEADTIME, SAT_HOLDOFF, MAX_DURATION, QUAL, FILTER, ENERGY, CFD, PAIR_WINDOW,
          LINK_BUDGET, BUDGET_BURST, MIN_RESERVE, RAMP, ENG_PERIOD, SPEC_PERIOD, SPEC_BUDGET,
          SPEC_BURST:
      return RegionRanged;
      default: return RegionUnmapped;
    endcase
  endfunction

  // An access whose PSLVERR breaks a rule of the register map lands in
  // AccessWrongError or AccessMissingError, which the covergroup ignores and
  // the tests' own checks report.
  function automatic access_e access_of(input logic write, input logic [11:0] addr,
                                        input logic [31:0] data, input logic [3:0] strobe,
                                        input logic error);
    region_e region;
    region = region_of(addr);
    case (region)
      RegionUnaligned: return write ? AccessWriteUnaligned : AccessReadUnaligned;
      RegionUnmapped: return write ? AccessWriteUnmapped : AccessReadUnmapped;
      default: ;
    endcase
    if (!write) begin
      if (error) return AccessWrongError;
      if (region == RegionCounter) return AccessReadCounter;
      if (region == RegionWriteOnly || region == RegionCommand) return AccessReadWriteOnly;
      return AccessRead;
    end
    case (region)
      RegionReadOnly: return error ? AccessWriteReadOnly : AccessMissingError;
      RegionCounter: return error ? AccessWriteCounter : AccessMissingError;
      RegionRanged: return error ? AccessRefusedRange : AccessWriteRanged;
      RegionPair: return error ? AccessRefusedPair : AccessWritePair;
      RegionCommand: begin
        if (error)
          return strobe[0] && (data & TIME_SET) != 0 ? AccessRefusedTimeSet : AccessWrongError;
        return strobe[0] && (data & TIME_SET) != 0 ? AccessTimeSet : AccessCommand;
      end
      default: begin
        if (error) return AccessWrongError;
        if (region == RegionClear) return AccessClear;
        return strobe == 4'hf ? AccessWrite : AccessWritePartial;
      end
    endcase
  endfunction

  // Stream

  logic in_packet;
  logic [31:0] packet_header;
  logic [31:0] beat_header;
  packet_kind_e beat_kind;
  word_position_e beat_position;

  function automatic packet_kind_e kind_of(input logic [31:0] header);
    if (header[31]) return KindEvent;
    case (header[28:26])
      PACKET_CARRY: return KindCarry;
      PACKET_PPS: return KindPps;
      PACKET_UTC: return KindUtc;
      PACKET_ENG: return KindEng;
      PACKET_SPEC: return KindSpec;
      default: return KindUnknown;
    endcase
  endfunction

  always_comb begin
    beat_header = in_packet ? packet_header : tdata;
    beat_kind   = kind_of(beat_header);
    if (!in_packet) beat_position = WordFirst;
    else if (tlast) beat_position = WordLast;
    else beat_position = WordBody;
  end

  covergroup cg_stream_stall with function sample (logic [4:0] word);
    cp_stalled_word: coverpoint word {
      bins event_first = {{KindEvent, WordFirst}};
      bins event_last = {{KindEvent, WordLast}};
      bins carry_first = {{KindCarry, WordFirst}};
      bins pps_first = {{KindPps, WordFirst}};
      bins pps_body = {{KindPps, WordBody}};
      bins pps_last = {{KindPps, WordLast}};
      bins utc_first = {{KindUtc, WordFirst}};
      bins utc_body = {{KindUtc, WordBody}};
      bins utc_last = {{KindUtc, WordLast}};
      bins eng_first = {{KindEng, WordFirst}};
      bins eng_body = {{KindEng, WordBody}};
      bins eng_last = {{KindEng, WordLast}};
      bins spec_first = {{KindSpec, WordFirst}};
      bins spec_body = {{KindSpec, WordBody}};
      bins spec_last = {{KindSpec, WordLast}};
      // An event packet has two words and a carry packet one, so neither has a body word
      ignore_bins event_body = {{KindEvent, WordBody}};
      ignore_bins carry_later = {{KindCarry, WordBody}, {KindCarry, WordLast}};
    }
  endgroup

  covergroup cg_time_packet with function sample (packet_kind_e kind, logic load);
    cp_kind: coverpoint kind {
      bins carry = {KindCarry}; bins pps = {KindPps}; bins utc = {KindUtc}; bins eng = {KindEng};
    }
    cp_carry: coverpoint load iff (kind == KindCarry) {bins wrap = {1'b0}; bins time_set = {1'b1};}
  endgroup

  // Spectrum packets

  localparam int SpecChannelLsb = 16;
  localparam int StatusSettings = 0;
  localparam int StatusUncorrectable = 1;
  localparam int StatusExtended = 2;

  covergroup cg_spec_packet with function sample (logic [3:0] channel, logic [2:0] flags);
    cp_channel: coverpoint channel {bins channel[] = {[0 : 15]};}
    cp_settings: coverpoint flags[StatusSettings] {bins clear = {0}; bins set = {1};}
    cp_uncorrectable: coverpoint flags[StatusUncorrectable] {bins clear = {0}; bins set = {1};}
    cp_extended: coverpoint flags[StatusExtended] {bins clear = {0}; bins set = {1};}
  endgroup

  // Event packets

  typedef struct packed {
    logic [3:0] channel;
    logic [1:0] event_class;
    logic       piled_up;
    logic [1:0] pairing;
    logic       veto;
    logic       no_cfd;
    logic       forced;
    logic [4:0] timing;
  } event_fields_t;

  function automatic event_fields_t event_fields(input logic [31:0] header,
                                                 input logic [31:0] time_word);
    event_fields_t fields;
    fields.channel = header[28:25];
    fields.event_class = header[24:23];
    fields.piled_up = header[22];
    fields.pairing = header[21:20];
    fields.veto = header[19];
    fields.no_cfd = header[18];
    fields.forced = header[17];
    fields.timing = {header[18], time_word[3:0]};
    return fields;
  endfunction

  covergroup cg_event with function sample (event_fields_t fields);
    cp_channel: coverpoint fields.channel {bins channel[] = {[0 : 15]};}
    cp_class: coverpoint fields.event_class {
      bins normal = {CLASS_NORMAL};
      bins ultrawide = {CLASS_ULTRAWIDE};
      bins saturated = {CLASS_SATURATED};
      // The class field has three values
      ignore_bins reserved = {2'd3};
    }
    cp_timing: coverpoint fields.timing {
      bins fraction[] = {[5'h00 : 5'h0F]};
      bins no_cfd = {5'h10};
      // An event without a crossing keeps fraction 0
      ignore_bins no_cfd_fraction = {[5'h11 : 5'h1F]};
    }
    cp_piled_up: coverpoint fields.piled_up {bins clear = {0}; bins set = {1};}
    cp_veto: coverpoint fields.veto {bins clear = {0}; bins set = {1};}
    cp_no_cfd: coverpoint fields.no_cfd {bins clear = {0}; bins set = {1};}
    cp_forced: coverpoint fields.forced {bins clear = {0}; bins set = {1};}
    cp_pairing: coverpoint fields.pairing {
      bins unpaired = {2'b00};
      bins high_kept = {2'b10};
      bins low_kept = {2'b11};
      // GAIN_LOW marks a kept report, and a kept report always carries PAIRED
      ignore_bins gain_low_alone = {2'b01};
    }
    x_class_piled_up: cross cp_class, cp_piled_up;
    x_class_veto: cross cp_class, cp_veto;
    x_class_no_cfd: cross cp_class, cp_no_cfd;
    x_class_forced: cross cp_class, cp_forced;
    x_class_pairing: cross cp_class, cp_pairing;
    x_pairing_veto: cross cp_pairing, cp_veto;
    x_forced_no_cfd: cross cp_forced, cp_no_cfd;
  endgroup

  // APB

  covergroup cg_apb with function sample (access_e access);
    cp_access: coverpoint access {
      bins read = {AccessRead};
      bins read_counter = {AccessReadCounter};
      bins read_write_only = {AccessReadWriteOnly};
      bins write = {AccessWrite};
      bins write_partial = {AccessWritePartial};
      bins write_ranged = {AccessWriteRanged};
      bins write_pair = {AccessWritePair};
      bins command = {AccessCommand};
      bins time_set = {AccessTimeSet};
      bins clear = {AccessClear};
      bins read_unaligned = {AccessReadUnaligned};
      bins write_unaligned = {AccessWriteUnaligned};
      bins read_unmapped = {AccessReadUnmapped};
      bins write_unmapped = {AccessWriteUnmapped};
      bins write_read_only = {AccessWriteReadOnly};
      bins write_counter = {AccessWriteCounter};
      bins refused_range = {AccessRefusedRange};
      bins refused_pair = {AccessRefusedPair};
      bins refused_time_set = {AccessRefusedTimeSet};
      // PSLVERR comes only from the cases of the register map, and every one of them gives it
      ignore_bins wrong_error = {AccessWrongError};
      ignore_bins missing_error = {AccessMissingError};
    }
  endgroup

  // Interrupts

  covergroup cg_irq_source with function sample (int unsigned source);
    cp_source_read: coverpoint source {
      bins align_error = {IrqAlignError};
      bins pattern_error = {IrqPatternError};
      bins time_fifo_drop = {IrqTimeFifoDrop};
      bins single_error = {IrqSingleError};
      bins double_error = {IrqDoubleError};
      bins commit_done = {IrqCommitDone};
      bins commit_forced = {IrqCommitForced};
      bins eng_merged = {IrqEngMerged};
      bins config_upset = {IrqConfigUpset};
      bins spec_overrun = {IrqSpecOverrun};
      bins spec_single = {IrqSpecSingle};
      bins spec_double = {IrqSpecDouble};
      bins burst = {IrqBurst};
    }
  endgroup

  covergroup cg_irq_pin with function sample (logic level);
    cp_irq: coverpoint level {bins rise = (0 => 1); bins fall = (1 => 0);}
  endgroup

  cg_stream_stall stream_stall = new();
  cg_time_packet time_packet = new();
  cg_spec_packet spec_packet = new();
  cg_event event_packet = new();
  cg_apb apb_access = new();
  cg_irq_source irq_source = new();
  cg_irq_pin irq_pin = new();

  // Samplers

  always @(posedge clk) begin
    if (!rst_n) begin
      in_packet <= 1'b0;
    end else if (tvalid === 1'b1) begin
      if (tready !== 1'b1) stream_stall.sample({beat_kind, beat_position});
      if (tready === 1'b1) begin
        in_packet <= !tlast;
        if (!in_packet) packet_header <= tdata;
        if (tlast && beat_kind == KindEvent) event_packet.sample(event_fields(beat_header, tdata));
        else if (tlast && beat_kind == KindSpec)
          spec_packet.sample(beat_header[SpecChannelLsb+:4], tdata[2:0]);
        else if (tlast)
          time_packet.sample(beat_kind, beat_kind == KindCarry && beat_header[CarryLoadBit]);
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && psel && penable && pready) begin
      apb_access.sample(access_of(pwrite, paddr, pwdata, pstrb, pslverr));
      if (!pwrite && !pslverr && paddr == IRQ_STATUS) begin
        for (int source = 0; source < NumIrqSources; source++) begin
          if (prdata[source]) irq_source.sample(source);
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n) irq_pin.sample(irq);
  end

  // Budget. The credit counters are not seen at the ports, so these two points
  // read the scheduler inside the top of the testbench.
`ifndef HDQ_GATE_LEVEL
  localparam int EventCounter = 0;
  localparam int EventWords = 2;

  logic event_on_exact_credit;
  logic spec_waits_event_goes;

  assign event_on_exact_credit = tb.u_dut.u_sched.load_event_high &&
      32'(tb.u_dut.u_sched.g_credit[EventCounter].u_credit.held) +
      32'(tb.u_dut.u_sched.g_credit[EventCounter].u_credit.gain &&
          !tb.u_dut.u_sched.g_credit[EventCounter].u_credit.at_cap) == EventWords;
  assign spec_waits_event_goes = tb.u_dut.u_sched.load_event_high &&
      tb.u_dut.u_sched.spec_word.valid;

  c_budget_event_exact_credits :
  cover property (@(posedge clk) disable iff (!rst_n) event_on_exact_credit);

  c_budget_spec_waits_event_goes :
  cover property (@(posedge clk) disable iff (!rst_n) spec_waits_event_goes);
`endif

endmodule
