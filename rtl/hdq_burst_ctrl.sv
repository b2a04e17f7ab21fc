// APB4 register file, counters, trigger record and interrupt of the burst trigger.
// An access is registered in its setup phase, decoded in the first access cycle and
// answered from flops in the second, so every access takes one wait state. The record,
// state registers and counters load from the engine's result of each pass, and the
// settings with their commit live in hdq_burst_ctrl_config. CTRL.ENABLE and IRQ_MASK (in
// hdq_ctrl_irq) are held in three copies, which that module's scrubber visits with the
// settings.
module hdq_burst_ctrl
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
#(
    parameter type apb_req_t = hdq_apb_req_t,
    parameter type apb_rsp_t = hdq_apb_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    input logic                                  boundary_next,
    input logic              [NUM_INSTANCES-1:0] live_now,
    input hdq_burst_result_t                     result,

    output hdq_burst_cfg_t cfg,
    output logic           enable,
    output logic           commit_restart,
    output logic           irq
);

  localparam int unsigned StrbWidth = APB_DATA_WIDTH / 8;
  localparam int unsigned CounterWidth = 32;
  localparam int unsigned CorrectionWidth = 16;
  localparam int unsigned RecordIndexWidth = $clog2(NUM_INSTANCES);
  localparam int unsigned SaturatedFlags = NUM_INSTANCES * BURST_BANDS;
  localparam int unsigned SaturatedSumWidth = $clog2(SaturatedFlags + 1);

  // SATURATED_BINS adds its low byte to the pass's sum and carries into the high part,
  // whose increment is kept ready in a register
  localparam int unsigned SaturatedLowWidth = 8;
  localparam int unsigned SaturatedHighWidth = CounterWidth - SaturatedLowWidth;

  typedef logic [APB_DATA_WIDTH-1:0] word_t;
  typedef logic [CounterWidth-1:0] counter_t;

  // Register layouts
  typedef struct packed {
    logic [30:0] reserved;
    logic        enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [27:0] reserved;
    logic        holdoff;
    logic        frozen;
    logic        commit_pending;
    logic        enabled;
  } status_reg_t;

  typedef struct packed {
    logic config_upset;
    logic saturated;
    logic trigger;
  } irq_bits_t;

  typedef struct packed {
    logic [15:0]              reserved;
    logic [NUM_INSTANCES-1:0] live;
    logic [NUM_INSTANCES-1:0] restart_pending;
    logic [NUM_INSTANCES-1:0] warming;
    logic [NUM_INSTANCES-1:0] ready;
  } inst_state_reg_t;

  // Direct registers
  irq_bits_t                                             irq_status;
  irq_bits_t                                             irq_mask;
  counter_t                                              triggers;
  counter_t                                              saturated_bins;
  logic            [ CorrectionWidth-1:0]                config_corrections;
  logic            [BIN_NUMBER_WIDTH-1:0]                bin_number;
  logic            [BIN_NUMBER_WIDTH-1:0]                rec_bin;
  hdq_burst_word_t                                       rec_info;
  logic            [   NUM_INSTANCES-1:0][SUM_WIDTH-1:0] rec_signal;
  logic            [   NUM_INSTANCES-1:0][SUM_WIDTH-1:0] rec_background;
  inst_state_reg_t                                       inst_state;
  logic                                                  frozen;
  logic                                                  holdoff;

  // Access in flight
  logic                                                  access_pwrite;
  logic            [  APB_ADDR_WIDTH-1:0]                access_addr;
  word_t                                                 access_wdata;
  logic            [       StrbWidth-1:0]                access_strb;
  logic                                                  decode;
  logic                                                  deferred_start;

  // Settings
  logic                                                  lookup_hit;
  word_t                                                 lookup_rdata;
  logic                                                  lookup_legal;
  logic                                                  commit_legal;
  logic                                                  do_write;
  logic                                                  commit;
  logic                                                  enable_next;
  logic                                                  commit_pending;
  logic                                                  config_corrected;
  logic                                                  scrub_enable;
  logic                                                  enable_corrected;
  logic                                                  scrub_irq_mask;
  logic                                                  irq_mask_corrected;

  hdq_burst_ctrl_config u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_addr       (access_addr),
      .lookup_wdata      (access_wdata),
      .lookup_strb       (access_strb),
      .lookup_hit        (lookup_hit),
      .lookup_rdata      (lookup_rdata),
      .lookup_legal      (lookup_legal),
      .commit_legal      (commit_legal),
      .write_valid       (do_write),
      .write_addr        (access_addr),
      .write_data        (access_wdata),
      .write_strb        (access_strb),
      .commit            (commit),
      .enable            (enable),
      .enable_next       (enable_next),
      .boundary_next     (boundary_next),
      .scrub_enable      (scrub_enable),
      .enable_corrected  (enable_corrected),
      .scrub_irq_mask    (scrub_irq_mask),
      .irq_mask_corrected(irq_mask_corrected),
      .cfg               (cfg),
      .commit_pending    (commit_pending),
      .commit_restart    (commit_restart),
      .corrected         (config_corrected)
  );

  // Decode in the first access cycle
  logic            [  APB_ADDR_WIDTH-1:0] addr;
  logic                                   record_hit;
  logic            [RecordIndexWidth-1:0] record_index;
  hdq_reg_kind_e                          kind;
  word_t                                  local_rdata;
  logic                                   commit_refused;
  logic                                   commit_request;
  status_reg_t                            status_word;
  inst_state_reg_t                        inst_state_word;

  assign addr = access_addr;
  assign record_hit = addr >= BREG_REC_BASE &&
      addr < BREG_REC_BASE + APB_ADDR_WIDTH'(NUM_INSTANCES * BREG_REC_STRIDE);
  assign record_index = addr[$clog2(BREG_REC_STRIDE)+:RecordIndexWidth];
  assign commit_request = access_strb[0] && access_wdata[0];

  // The state of the last pass is gone once the block is disabled
  always_comb begin
    status_word                = '0;
    status_word.enabled        = enable;
    status_word.commit_pending = commit_pending;
    status_word.frozen         = frozen && enable;
    status_word.holdoff        = holdoff && enable;

    inst_state_word            = enable ? inst_state : '0;
    inst_state_word.live       = live_now;
  end

  always_comb begin
    kind        = KIND_NONE;
    local_rdata = '0;
    if (record_hit) begin
      kind = KIND_READ_ONLY;
      local_rdata = addr[2] ? word_t'(rec_background[record_index]) :
          word_t'(rec_signal[record_index]);
    end else if (lookup_hit) begin
      kind        = KIND_SHADOW;
      local_rdata = lookup_rdata;
    end else begin
      case (addr)
        BREG_ID: begin
          kind        = KIND_READ_ONLY;
          local_rdata = BURST_ID_VALUE;
        end
        BREG_VERSION: begin
          kind        = KIND_READ_ONLY;
          local_rdata = BURST_VERSION_VALUE;
        end
        BREG_CTRL: begin
          kind        = KIND_READ_WRITE;
          local_rdata = ctrl_reg_t'{enable: enable, default: '0};
        end
        BREG_COMMIT: kind = KIND_WRITE_ONLY;
        BREG_STATUS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = status_word;
        end
        BREG_IRQ_STATUS: begin
          kind        = KIND_CLEAR;
          local_rdata = word_t'(irq_status);
        end
        BREG_IRQ_MASK: begin
          kind        = KIND_READ_WRITE;
          local_rdata = word_t'(irq_mask);
        end
        BREG_BIN_NUMBER: begin
          kind        = KIND_READ_ONLY;
          local_rdata = bin_number;
        end
        BREG_INST_STATE: begin
          kind        = KIND_READ_ONLY;
          local_rdata = inst_state_word;
        end
        BREG_TRIGGERS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = triggers;
        end
        BREG_SATURATED_BINS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = saturated_bins;
        end
        BREG_CONFIG_CORRECTIONS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(config_corrections);
        end
        BREG_REC_BIN: begin
          kind        = KIND_READ_ONLY;
          local_rdata = rec_bin;
        end
        BREG_REC_INFO: begin
          kind        = KIND_READ_ONLY;
          local_rdata = rec_info;
        end
        default:     kind = KIND_NONE;
      endcase
    end

    if (addr[1:0] != 2'b00) begin
      kind = KIND_NONE;
    end
  end

  assign commit_refused = commit_request && !commit_legal;

  // Access sequence
  hdq_ctrl_apb #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp),
      .access_pwrite (access_pwrite),
      .access_addr   (access_addr),
      .access_wdata  (access_wdata),
      .access_strb   (access_strb),
      .decode        (decode),
      .decode_kind   (kind),
      .decode_legal  (lookup_legal),
      .decode_refused(commit_refused),
      .decode_rdata  (local_rdata),
      .deferred_read (1'b0),
      .deferred_start(deferred_start),
      .deferred_valid(1'b0),
      .deferred_data ('0),
      .write         (do_write)
  );

  // Writes at the end of the access phase
  ctrl_reg_t ctrl_merged;
  irq_bits_t irq_set;
  irq_bits_t irq_status_next;
  irq_bits_t irq_mask_next;

  logic      enable_load;
  logic      irq_status_write;
  logic      irq_mask_write;

  assign commit = do_write && access_addr == BREG_COMMIT && commit_request;
  assign ctrl_merged = ctrl_reg_t'(merge_bytes(word_t'(enable), access_wdata, access_strb));
  assign enable_load = do_write && access_addr == BREG_CTRL;
  assign enable_next = enable_load ? ctrl_merged.enable : enable;
  assign irq_status_write = do_write && access_addr == BREG_IRQ_STATUS;
  assign irq_mask_write = do_write && access_addr == BREG_IRQ_MASK;

  // Results, taken while enabled
  logic result_load;
  logic trigger_load;

  assign result_load  = result.valid && enable;
  assign trigger_load = result_load && result.fire;

  always_comb begin
    irq_set              = '0;
    irq_set.trigger      = trigger_load;
    irq_set.saturated    = result_load && result.saturated != '0;
    irq_set.config_upset = config_corrected;
  end

  // IRQ_STATUS and IRQ_MASK
  hdq_ctrl_irq #(
      .WIDTH($bits(irq_bits_t))
  ) u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .status_write  (irq_status_write),
      .mask_write    (irq_mask_write),
      .write_data    (access_wdata),
      .write_strb    (access_strb),
      .set           (irq_set),
      .mask_scrub    (scrub_irq_mask),
      .status        (irq_status),
      .status_next   (irq_status_next),
      .mask          (irq_mask),
      .mask_next     (irq_mask_next),
      .mask_corrected(irq_mask_corrected)
  );

  // The interrupt follows IRQ_STATUS and IRQ_MASK in the same cycle, so it is registered
  // from their next values
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= (irq_status_next & irq_mask_next) != '0;
    end
  end

  // CTRL.ENABLE in three copies
  hdq_ctrl_tmr #(
      .WIDTH(1)
  ) u_enable (
      .clk       (clk),
      .rst_n     (rst_n),
      .load      (enable_load),
      .load_value(ctrl_merged.enable),
      .scrub     (scrub_enable),
      .value     (enable),
      .corrected (enable_corrected)
  );

  // Record of the last trigger
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_bin        <= '0;
      rec_info       <= '0;
      rec_signal     <= '0;
      rec_background <= '0;
    end else if (trigger_load) begin
      rec_bin <= result.number;
      rec_info <= '{
          instances: result.trigger.instances,
          range_index: result.trigger.range_index,
          level: result.trigger.level,
          number: result.trigger.number,
          default: '0
      };
      rec_signal <= result.signal;
      rec_background <= result.background;
    end
  end

  // State after the last pass, dropped while disabled
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_number <= '0;
      inst_state <= '0;
      frozen     <= 1'b0;
      holdoff    <= 1'b0;
    end else begin
      if (result_load) begin
        bin_number <= result.number;
      end
      if (!enable) begin
        inst_state <= '0;
        frozen     <= 1'b0;
        holdoff    <= 1'b0;
      end else if (result_load) begin
        inst_state <= '{
            ready: result.ready,
            warming: result.warming,
            restart_pending: result.restart_pending,
            default: '0
        };
        frozen <= result.frozen;
        holdoff <= result.holdoff;
      end
    end
  end

  // Counters
  logic [ SaturatedSumWidth-1:0] saturated_sum;
  logic [   SaturatedLowWidth:0] saturated_low_sum;
  logic [SaturatedHighWidth-1:0] saturated_high_next;
  logic                          saturated_high_full;

  always_comb begin
    saturated_sum = '0;
    for (int flag = 0; flag < SaturatedFlags; flag++) begin
      saturated_sum += SaturatedSumWidth'(result.saturated[flag/BURST_BANDS][flag%BURST_BANDS]);
    end
  end

  assign saturated_low_sum = {1'b0, saturated_bins[SaturatedLowWidth-1:0]} +
      (SaturatedLowWidth + 1)'(saturated_sum);

  // Results come thousands of cycles apart, so the registered increments of the trigger
  // count and of the high part are always up to date when a result arrives
  counter_t triggers_next;
  logic     triggers_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      triggers_next       <= counter_t'(1);
      triggers_full       <= 1'b0;
      saturated_high_next <= SaturatedHighWidth'(1);
      saturated_high_full <= 1'b0;
    end else begin
      triggers_next       <= triggers + 1'b1;
      triggers_full       <= triggers == '1;
      saturated_high_next <= saturated_bins[CounterWidth-1:SaturatedLowWidth] + 1'b1;
      saturated_high_full <= saturated_bins[CounterWidth-1:SaturatedLowWidth] == '1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      triggers           <= '0;
      saturated_bins     <= '0;
      config_corrections <= '0;
    end else begin
      if (trigger_load && !triggers_full) begin
        triggers <= triggers_next;
      end
      if (result_load && saturated_low_sum[SaturatedLowWidth]) begin
        saturated_bins <= saturated_high_full ? '1 :
            {saturated_high_next, saturated_low_sum[SaturatedLowWidth-1:0]};
      end else if (result_load) begin
        saturated_bins[SaturatedLowWidth-1:0] <= saturated_low_sum[SaturatedLowWidth-1:0];
      end
      if (config_corrected && config_corrections != '1) begin
        config_corrections <= config_corrections + 1'b1;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{
    deferred_start,
    access_pwrite,
    decode,
    ctrl_merged.reserved,
    result.trigger.valid
  };

`ifndef SYNTHESIS
  a_counters_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) triggers >= $past(
      triggers
  ) && saturated_bins >= $past(
      saturated_bins
  ) && config_corrections >= $past(
      config_corrections
  ))
  else $error("hdq_burst_ctrl: a status counter went down or wrapped");

  a_saturated_bins_sum :
  assert property (@(posedge clk) disable iff (!rst_n)
      result_load |=> 64'(saturated_bins) == ((64'($past(
      saturated_bins
  )) + 64'($past(
      saturated_sum
  )) > 64'(counter_t'('1))) ? 64'(counter_t'('1)) : 64'($past(
      saturated_bins
  )) + 64'($past(
      saturated_sum
  ))))
  else $error("hdq_burst_ctrl: SATURATED_BINS did not add the pass's saturated counts");

  a_results_apart :
  assert property (@(posedge clk) disable iff (!rst_n) result.valid |=> !result.valid [* 2])
  else $error("hdq_burst_ctrl: results less than three cycles apart");
`endif

endmodule
