// Shared definitions of the burst trigger block
package hdq_burst_pkg;

  import hdq_pkg::*;

  // Counting
  localparam int unsigned BURST_BANDS = 4;
  localparam int unsigned BAND_WIDTH = $clog2(BURST_BANDS);
  localparam int unsigned BAND_EDGES = BURST_BANDS - 1;
  localparam int unsigned BIN_COUNT_WIDTH = 16;
  localparam int unsigned BIN_CYCLES_WIDTH = 24;
  localparam int unsigned BIN_CYCLES_MIN = 4096;
  localparam int unsigned BIN_CYCLES_MAX = 1 << 23;
  localparam int unsigned BIN_NUMBER_WIDTH = 32;
  localparam int unsigned BURST_STREAMS = NUM_INSTANCES * BURST_BANDS;

  // Windows, background and tests
  localparam int unsigned WINDOW_WIDTH = BIN_COUNT_WIDTH + BURST_LEVELS - 1;
  localparam int unsigned SUM_WIDTH = WINDOW_WIDTH + BAND_WIDTH;
  localparam int unsigned HISTORY_WIDTH = BURST_LEVELS;
  localparam int unsigned HISTORY_MAX = 1 << (BURST_LEVELS - 1);
  localparam int unsigned AVERAGE_WIDTH = 32;
  localparam int unsigned AVERAGE_FRACTION = 16;
  localparam int unsigned TAU_WIDTH = 4;
  localparam int unsigned TAU_MAX = 12;
  localparam int unsigned LATCH_WIDTH = 4;
  localparam int unsigned LATCH_MAX = 12;
  localparam int unsigned WARMUP_WIDTH = TAU_MAX + 1;
  localparam int unsigned K2_WIDTH = 12;
  localparam int unsigned K2_FRACTION = 4;
  localparam int unsigned EXCESS_WIDTH = 16;
  localparam int unsigned HOLDOFF_WIDTH = 16;
  localparam int unsigned DETECTOR_WIDTH = 3;

  // Engine timing, in cycles from the boundary cycle that ends a bin
  localparam int unsigned COUNT_LATENCY = 2;
  localparam int unsigned PASS_BOUND = 1000;
  localparam int unsigned RESULT_LATENCY = 1024;

  // Active settings
  typedef struct packed {
    logic [BIN_CYCLES_WIDTH-1:0]                bin_cycles;
    logic [BAND_EDGES-1:0][SPEC_BIN_WIDTH-1:0]  edges;
    logic [NUM_INSTANCES-1:0][NUM_CHANNELS-1:0] ch_mask;
    logic                                       exclude_veto;
    logic [TAU_WIDTH-1:0]                       tau;
    logic [LATCH_WIDTH-1:0]                     latch;
    logic [BURST_LEVELS-1:0]                    level_en;
    logic [BURST_RANGES-1:0]                    range_en;
    logic [NUM_INSTANCES-1:0]                   inst_en;
    logic [DETECTOR_WIDTH-1:0]                  min_detectors;
    logic [BURST_RANGES-1:0][BURST_BANDS-1:0]   ranges;
    logic [EXCESS_WIDTH-1:0]                    min_excess;
    logic [HOLDOFF_WIDTH-1:0]                   holdoff;
    logic [BURST_LEVELS-1:0][K2_WIDTH-1:0]      k2;
  } hdq_burst_cfg_t;

  localparam hdq_burst_cfg_t BURST_CFG_RESET = '{
      bin_cycles: 24'd7_200_000,
      edges: {9'd128, 9'd32, 9'd8},
      ch_mask: '1,
      exclude_veto: 1'b1,
      tau: 4'd8,
      latch: 4'd9,
      level_en: '1,
      range_en: '1,
      inst_en: '1,
      min_detectors: 3'd2,
      ranges: {4'b1111, 4'b1110, 4'b0110, 4'b0010},
      min_excess: 16'd16,
      holdoff: 16'd256,
      k2: {BURST_LEVELS{12'd400}}
  };

  // Counts of one bin from the count unit to the engine, valid for one cycle
  // COUNT_LATENCY cycles after the boundary cycle that ends the bin
  typedef struct packed {
    logic                                                           valid;
    logic [BIN_NUMBER_WIDTH-1:0]                                    number;
    logic [NUM_INSTANCES-1:0]                                       live_lost;
    logic                                                           history_restart;
    logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0]                      saturated;
    logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][BIN_COUNT_WIDTH-1:0] counts;
  } hdq_burst_bin_t;

  // Results of one pass, valid for one cycle RESULT_LATENCY - 1 cycles after the
  // boundary cycle, so that the registers loaded from them show in the result cycle
  typedef struct packed {
    logic                                      valid;
    logic [BIN_NUMBER_WIDTH-1:0]               number;
    logic                                      fire;
    hdq_burst_trigger_t                        trigger;
    logic [NUM_INSTANCES-1:0][SUM_WIDTH-1:0]   signal;
    logic [NUM_INSTANCES-1:0][SUM_WIDTH-1:0]   background;
    logic [NUM_INSTANCES-1:0]                  ready;
    logic [NUM_INSTANCES-1:0]                  warming;
    logic [NUM_INSTANCES-1:0]                  restart_pending;
    logic                                      frozen;
    logic                                      holdoff;
    logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0] saturated;
  } hdq_burst_result_t;

  // Register map
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_VERSION = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_CTRL = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_STATUS = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_IRQ_STATUS = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_IRQ_MASK = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_BIN_NUMBER = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_INST_STATE = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_TRIGGERS = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_SATURATED_BINS = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_CONFIG_CORRECTIONS = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_REC_BIN = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_REC_INFO = 12'h034;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_REC_BASE = 12'h040;
  localparam int unsigned BREG_REC_STRIDE = 'h8;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_BIN_CYCLES = 12'h080;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_BANDS = 12'h084;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_CH_MASK_BASE = 12'h088;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_COUNTING = 12'h090;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_AVERAGE = 12'h094;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_TESTS = 12'h098;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_RANGES = 12'h09C;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_MIN_EXCESS = 12'h0A0;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_HOLDOFF = 12'h0A4;
  localparam logic [APB_ADDR_WIDTH-1:0] BREG_K2_BASE = 12'h0C0;

  localparam logic [31:0] BURST_ID_VALUE = 32'h4844_4254;
  localparam logic [31:0] BURST_VERSION_VALUE = 32'h0001_0200;

endpackage
