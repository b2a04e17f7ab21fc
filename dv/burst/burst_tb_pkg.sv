// Register map of the burst trigger block, as the specification gives it, and testbench constants
package burst_tb_pkg;

  localparam int Instances = 4;
  localparam int Lanes = 4;
  localparam int Bands = 4;
  localparam int Levels = 10;

  typedef logic [11:0] addr_t;

  // Port layouts of the specification: an instance's feed and the trigger
  typedef hdq_tb_pkg::burst_feed_t feed_t;
  typedef hdq_tb_pkg::burst_trigger_t trigger_t;

  localparam addr_t ID = 12'h000;
  localparam addr_t VERSION = 12'h004;
  localparam addr_t CTRL = 12'h008;
  localparam addr_t COMMIT = 12'h00C;
  localparam addr_t STATUS = 12'h010;
  localparam addr_t IRQ_STATUS = 12'h014;
  localparam addr_t IRQ_MASK = 12'h018;
  localparam addr_t BIN_NUMBER = 12'h01C;
  localparam addr_t INST_STATE = 12'h020;
  localparam addr_t TRIGGERS = 12'h024;
  localparam addr_t SATURATED_BINS = 12'h028;
  localparam addr_t CONFIG_CORRECTIONS = 12'h02C;
  localparam addr_t REC_BIN = 12'h030;
  localparam addr_t REC_INFO = 12'h034;
  localparam addr_t BIN_CYCLES = 12'h080;
  localparam addr_t BANDS = 12'h084;
  localparam addr_t COUNTING = 12'h090;
  localparam addr_t AVERAGE = 12'h094;
  localparam addr_t TESTS = 12'h098;
  localparam addr_t RANGES = 12'h09C;
  localparam addr_t MIN_EXCESS = 12'h0A0;
  localparam addr_t HOLDOFF = 12'h0A4;

  localparam logic [31:0] IdValue = 32'h4844_4254;
  localparam logic [31:0] VersionValue = 32'h0001_0200;

  // STATUS and IRQ_STATUS bits
  localparam int StatusEnabled = 0;
  localparam int StatusCommitPending = 1;
  localparam int StatusFrozen = 2;
  localparam int StatusHoldoff = 3;
  localparam logic [31:0] IrqTrigger = 32'h1;
  localparam logic [31:0] IrqSaturated = 32'h2;
  localparam logic [31:0] IrqConfigUpset = 32'h4;

  function automatic addr_t REC_S(input int instance_index);
    return addr_t'(12'h040 + 8 * instance_index);
  endfunction

  function automatic addr_t REC_B(input int instance_index);
    return addr_t'(12'h044 + 8 * instance_index);
  endfunction

  function automatic addr_t CH_MASK(input int pair);
    return addr_t'(12'h088 + 4 * pair);
  endfunction

  function automatic addr_t K2(input int level);
    return addr_t'(12'h0C0 + 4 * level);
  endfunction

  function automatic logic [31:0] bands_value(input int edge1, input int edge2, input int edge3);
    return 32'(edge1) | 32'(edge2) << 10 | 32'(edge3) << 20;
  endfunction

  function automatic logic [31:0] average_value(input int tau, input int latch);
    return 32'(tau) | 32'(latch) << 8;
  endfunction

  function automatic logic [31:0] tests_value(input int level_en, input int range_en, input int inst_en,
                                              input int min_detectors);
    return 32'(level_en) | 32'(range_en) << 16 | 32'(inst_en) << 24 | 32'(min_detectors) << 28;
  endfunction

  // INST_STATE fields
  function automatic logic [3:0] ready_bits(input logic [31:0] state);
    return state[3:0];
  endfunction

  function automatic logic [3:0] warming_bits(input logic [31:0] state);
    return state[7:4];
  endfunction

  function automatic logic [3:0] pending_bits(input logic [31:0] state);
    return state[11:8];
  endfunction

  function automatic logic [3:0] live_bits(input logic [31:0] state);
    return state[15:12];
  endfunction

  function automatic string reg_name(input addr_t addr);
    case (addr)
      ID: return "ID";
      VERSION: return "VERSION";
      CTRL: return "CTRL";
      COMMIT: return "COMMIT";
      STATUS: return "STATUS";
      IRQ_STATUS: return "IRQ_STATUS";
      IRQ_MASK: return "IRQ_MASK";
      BIN_NUMBER: return "BIN_NUMBER";
      INST_STATE: return "INST_STATE";
      TRIGGERS: return "TRIGGERS";
      SATURATED_BINS: return "SATURATED_BINS";
      CONFIG_CORRECTIONS: return "CONFIG_CORRECTIONS";
      REC_BIN: return "REC_BIN";
      REC_INFO: return "REC_INFO";
      BIN_CYCLES: return "BIN_CYCLES";
      BANDS: return "BANDS";
      COUNTING: return "COUNTING";
      AVERAGE: return "AVERAGE";
      TESTS: return "TESTS";
      RANGES: return "RANGES";
      MIN_EXCESS: return "MIN_EXCESS";
      HOLDOFF: return "HOLDOFF";
      default: return $sformatf("register %03h", addr);
    endcase
  endfunction

endpackage
