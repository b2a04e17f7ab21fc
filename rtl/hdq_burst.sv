// Burst trigger, one per ASIC, fed by the four instances.
// The count unit bins each instance's reports into four energy bands. After every bin
// boundary one engine pass updates the averages and latches, steps the windows of
// every level and tests them against the background, and a firing test goes back to
// the instances as one trigger pulse a fixed time after the boundary.
module hdq_burst
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  hdq_burst_feed_t    [NUM_INSTANCES-1:0] burst_feed,
    output hdq_burst_trigger_t                     burst_trigger,

    // APB4 completer
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [  APB_ADDR_WIDTH-1:0] paddr,
    input  logic [  APB_DATA_WIDTH-1:0] pwdata,
    input  logic [APB_DATA_WIDTH/8-1:0] pstrb,
    input  logic [  APB_PROT_WIDTH-1:0] pprot,
    output logic [  APB_DATA_WIDTH-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr,

    output logic irq
);

  logic                                     rst_n_sync;
  hdq_apb_req_t                             apb_req;
  hdq_apb_rsp_t                             apb_rsp;
  hdq_burst_cfg_t                           cfg;
  logic                                     enable;
  logic                                     commit_restart;
  logic                                     boundary_next;
  logic              [NUM_INSTANCES-1:0]    live_now;
  hdq_burst_bin_t                           bin_counts;
  hdq_burst_result_t                        result;

  hdq_rst_sync u_rst_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // Feeds, bands and bin counters
  hdq_burst_count u_count (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .cfg           (cfg),
      .enable        (enable),
      .commit_restart(commit_restart),
      .burst_feed    (burst_feed),
      .boundary_next (boundary_next),
      .live_now      (live_now),
      .bin_counts    (bin_counts)
  );

  // ENGINE: hdq_burst_background, hdq_burst_windows and hdq_burst_test take bin_counts,
  // cfg and enable and give result

  // Trigger to the instances, in the result cycle
  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      burst_trigger <= '0;
    end else begin
      burst_trigger       <= result.trigger;
      burst_trigger.valid <= result.valid && result.fire && enable;
    end
  end

  // Registers, settings and interrupt
  assign apb_req = '{
          psel: psel,
          penable: penable,
          pwrite: pwrite,
          paddr: paddr,
          pwdata: pwdata,
          pstrb: pstrb,
          pprot: pprot
      };

  hdq_burst_ctrl #(
      .apb_req_t(hdq_apb_req_t),
      .apb_rsp_t(hdq_apb_rsp_t)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n_sync),
      .apb_req       (apb_req),
      .apb_rsp       (apb_rsp),
      .boundary_next (boundary_next),
      .live_now      (live_now),
      .result        (result),
      .cfg           (cfg),
      .enable        (enable),
      .commit_restart(commit_restart),
      .irq           (irq)
  );

  assign prdata  = apb_rsp.prdata;
  assign pready  = apb_rsp.pready;
  assign pslverr = apb_rsp.pslverr;

endmodule
