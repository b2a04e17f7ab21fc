// Register map of the burst trigger block as software sees it
package hdq_quad_pkg;

  typedef logic [11:0] block_addr_t;

  localparam int NumInstances = 4;
  localparam int NumLevels = 10;

  // status and control
  localparam block_addr_t BLOCK_ID = 12'h000;
  localparam block_addr_t BLOCK_VERSION = 12'h004;
  localparam block_addr_t BLOCK_CTRL = 12'h008;
  localparam block_addr_t BLOCK_COMMIT = 12'h00C;
  localparam block_addr_t BLOCK_STATUS = 12'h010;
  localparam block_addr_t BLOCK_IRQ_STATUS = 12'h014;
  localparam block_addr_t BLOCK_IRQ_MASK = 12'h018;
  localparam block_addr_t BIN_NUMBER = 12'h01C;
  localparam block_addr_t INST_STATE = 12'h020;
  localparam block_addr_t TRIGGERS = 12'h024;
  localparam block_addr_t SATURATED_BINS = 12'h028;
  localparam block_addr_t BLOCK_CONFIG_CORRECTIONS = 12'h02C;
  localparam block_addr_t REC_BIN = 12'h030;
  localparam block_addr_t REC_INFO = 12'h034;

  function automatic block_addr_t REC_S(input int unsigned instance_index);
    return block_addr_t'(12'h040 + 8 * instance_index);
  endfunction

  function automatic block_addr_t REC_B(input int unsigned instance_index);
    return block_addr_t'(12'h044 + 8 * instance_index);
  endfunction

  // shadowed settings
  localparam block_addr_t BIN_CYCLES = 12'h080;
  localparam block_addr_t BANDS = 12'h084;
  localparam block_addr_t CH_MASK_01 = 12'h088;
  localparam block_addr_t CH_MASK_23 = 12'h08C;
  localparam block_addr_t COUNTING = 12'h090;
  localparam block_addr_t AVERAGE = 12'h094;
  localparam block_addr_t TESTS = 12'h098;
  localparam block_addr_t RANGES = 12'h09C;
  localparam block_addr_t MIN_EXCESS = 12'h0A0;
  localparam block_addr_t HOLDOFF = 12'h0A4;

  function automatic block_addr_t K2(input int unsigned level);
    return block_addr_t'(12'h0C0 + 4 * level);
  endfunction

  localparam logic [31:0] BLOCK_ENABLE = 32'h1;
  localparam int BlockStatusEnabled = 0;
  localparam int BlockStatusCommitPending = 1;
  localparam int BlockIrqTrigger = 0;

  function automatic logic [31:0] average(input int unsigned tau, input int unsigned latch);
    return 32'(tau) | 32'(latch) << 8;
  endfunction

  function automatic logic [31:0] tests(input int unsigned level_enable, input int unsigned range_enable,
                                        input int unsigned instance_enable,
                                        input int unsigned min_detectors);
    return 32'(level_enable) | 32'(range_enable) << 16 | 32'(instance_enable) << 24 |
        32'(min_detectors) << 28;
  endfunction

  function automatic logic [31:0] bands(input int unsigned edge1, input int unsigned edge2,
                                        input int unsigned edge3);
    return 32'(edge1) | 32'(edge2) << 10 | 32'(edge3) << 20;
  endfunction

  // INST_STATE fields of one instance
  function automatic bit inst_ready(input logic [31:0] state, input int instance_index);
    return state[instance_index];
  endfunction

  function automatic bit inst_warming(input logic [31:0] state, input int instance_index);
    return state[4+instance_index];
  endfunction

  function automatic bit inst_restart_pending(input logic [31:0] state, input int instance_index);
    return state[8+instance_index];
  endfunction

  function automatic bit inst_live(input logic [31:0] state, input int instance_index);
    return state[12+instance_index];
  endfunction

endpackage
