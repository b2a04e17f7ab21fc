// Cover points of the burst trigger block, bound into hdq_burst.

// A gate-level netlist keeps neither the RTL hierarchy to bind into nor the block's package
`ifndef HDQ_GATE_LEVEL
module hdq_burst_cover
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports
    input hdq_burst_feed_t    [ NUM_INSTANCES-1:0] burst_feed,
    input hdq_burst_trigger_t                      burst_trigger,
    input logic                                    psel,
    input logic                                    penable,
    input logic                                    pwrite,
    input logic               [APB_ADDR_WIDTH-1:0] paddr,
    input logic               [APB_DATA_WIDTH-1:0] pwdata,
    input logic               [APB_DATA_WIDTH-1:0] prdata,
    input logic                                    pready,
    input logic                                    pslverr,

    // Settings, bins and passes
    input hdq_burst_cfg_t                        cfg,
    input logic                                  enable,
    input logic                                  commit_restart,
    input logic                                  boundary_next,
    input hdq_burst_bin_t                        bin_counts,
    input logic                                  pass_start,
    input logic                                  pass_busy,
    input logic                                  frozen,
    input logic              [NUM_INSTANCES-1:0] restart_pending,
    input hdq_burst_result_t                     result
);

  // Feed entries on any lane
  logic any_lane;

  always_comb begin
    any_lane = 1'b0;
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        any_lane |= burst_feed[instance_index].lane[lane].valid;
      end
    end
  end

  // The boundary cycle follows the cycle of boundary_next
  logic boundary_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      boundary_cycle <= 1'b0;
    end else begin
      boundary_cycle <= boundary_next;
    end
  end

  // A COMMIT write that asks for a commit, in its last access cycle
  logic commit_done;

  assign commit_done = psel && penable && pready && pwrite && paddr == BREG_COMMIT && pwdata[0];

  // A read in its last access cycle
  logic read_done;

  assign read_done = psel && penable && pready && !pwrite && !pslverr;

  // Settings taken while enabled, with and without a history restart
  hdq_burst_cfg_t cfg_before;
  logic           enable_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg_before    <= BURST_CFG_RESET;
      enable_before <= 1'b0;
    end else begin
      cfg_before    <= cfg;
      enable_before <= enable;
    end
  end

  // Triggers
  covergroup cg_burst_trigger with function sample (
      logic [BURST_LEVEL_WIDTH-1:0] level,
      logic [BURST_RANGE_WIDTH-1:0] range_index,
      logic [DETECTOR_WIDTH-1:0] min_detectors
  );
    cp_level: coverpoint level {bins level[] = {[0 : BURST_LEVELS - 1]};}
    cp_range: coverpoint range_index {bins range_index[] = {[0 : BURST_RANGES - 1]};}
    cp_min_detectors: coverpoint min_detectors {bins detectors[] = {[1 : NUM_INSTANCES]};}
  endgroup

  cg_burst_trigger burst_trigger_cover = new();

  always @(posedge clk) begin
    if (rst_n && burst_trigger.valid) begin
      burst_trigger_cover.sample(burst_trigger.level, burst_trigger.range_index, cfg.min_detectors);
    end
  end

  // Entries of each lane of each instance in the last cycle of a bin and in the boundary cycle,
  // as {boundary cycle, instance, lane}
  localparam int unsigned LaneWidth = $clog2(NUM_LANES);
  localparam int unsigned EntryWidth = 1 + INSTANCE_WIDTH + LaneWidth;
  localparam int unsigned FeedLanes = NUM_INSTANCES * NUM_LANES;

  covergroup cg_burst_boundary_feed with function sample (logic [EntryWidth-1:0] entry);
    cp_entry: coverpoint entry {
      bins last_cycle[] = {[0 : FeedLanes - 1]};
      bins boundary_cycle[] = {[FeedLanes : 2 * FeedLanes - 1]};
    }
  endgroup

  cg_burst_boundary_feed burst_boundary_feed_cover = new();

  always @(posedge clk) begin
    if (rst_n && enable && (boundary_next || boundary_cycle)) begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (burst_feed[instance_index].lane[lane].valid) begin
            burst_boundary_feed_cover.sample(
                EntryWidth'({boundary_cycle, INSTANCE_WIDTH'(instance_index), LaneWidth'(lane)}));
          end
        end
      end
    end
  end

  // Freeze and retrigger
  c_burst_trigger_freezes :
  cover property (@(posedge clk) disable iff (!rst_n) result.valid && result.fire && result.frozen);

  c_burst_retrigger_no_freeze :
  cover property (@(posedge clk) disable iff (!rst_n)
      result.valid && result.fire && result.holdoff && !result.frozen);

  // Restarts held through a freeze, then applied
  c_burst_restart_pending_in_freeze :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && frozen ##1 restart_pending != '0);

  c_burst_restart_pending_applied :
  cover property (@(posedge clk) disable iff (!rst_n) pass_start && !frozen && restart_pending != '0);

  // Counting
  c_burst_saturated_bin :
  cover property (@(posedge clk) disable iff (!rst_n) bin_counts.valid && bin_counts.saturated != '0);

  c_burst_saturated_bins_past_byte :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && paddr == BREG_SATURATED_BINS && prdata > 255);

  c_burst_feed_after_boundary_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) boundary_cycle && enable ##1 any_lane);

  // Settings
  c_burst_commit_refused :
  cover property (@(posedge clk) disable iff (!rst_n) commit_done && pslverr);

  c_burst_commit_history_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      enable && enable_before && boundary_cycle && cfg != cfg_before && commit_restart);

  c_burst_commit_thresholds_at_boundary :
  cover property (@(posedge clk) disable iff (!rst_n)
      enable && enable_before && boundary_cycle && cfg != cfg_before && !commit_restart);

  c_burst_commit_while_disabled :
  cover property (@(posedge clk) disable iff (!rst_n) !enable && !enable_before && cfg != cfg_before);

  // Scrubber corrections, counted and saturated
  c_burst_config_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && paddr == BREG_CONFIG_CORRECTIONS && prdata != '0);

  c_burst_config_corrections_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_done && paddr == BREG_CONFIG_CORRECTIONS && prdata == 32'h0000_ffff);

  // Disable
  c_burst_disable_mid_pass :
  cover property (@(posedge clk) disable iff (!rst_n) enable_before && !enable && pass_busy);

endmodule

bind hdq_burst hdq_burst_cover u_cover (
    .clk            (clk),
    .rst_n          (rst_n_sync),
    .burst_feed     (burst_feed),
    .burst_trigger  (burst_trigger),
    .psel           (psel),
    .penable        (penable),
    .pwrite         (pwrite),
    .paddr          (paddr),
    .pwdata         (pwdata),
    .prdata         (prdata),
    .pready         (pready),
    .pslverr        (pslverr),
    .cfg            (cfg),
    .enable         (enable),
    .commit_restart (commit_restart),
    .boundary_next  (boundary_next),
    .bin_counts     (bin_counts),
    .pass_start     (pass_start),
    .pass_busy      (pass_busy),
    .frozen         (frozen),
    .restart_pending(restart_pending),
    .result         (result)
);
`endif
