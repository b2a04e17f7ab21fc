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

  logic                                  rst_n_sync;
  hdq_apb_req_t                          apb_req;
  hdq_apb_rsp_t                          apb_rsp;
  hdq_burst_cfg_t                        cfg;
  logic                                  enable;
  logic                                  commit_restart;
  logic                                  boundary_next;
  logic              [NUM_INSTANCES-1:0] live_now;
  hdq_burst_bin_t                        bin_counts;
  hdq_burst_result_t                     result;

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

  // Engine: background and sequencer, windows, tests
  logic                                                             frozen;
  logic                                                             tests_done;
  logic                                                             pass_start;
  logic                                                             pass_busy;
  logic                                                             window_step;
  logic                                                             window_step_high;
  logic [BURST_LEVEL_WIDTH-1:0]                                     window_level;
  logic                                                             test_slot;
  logic                                                             test_group;
  logic                                                             test_valid;
  logic [BURST_LEVEL_WIDTH-1:0]                                     test_level;
  logic [BURST_RANGE_WIDTH-1:0]                                     test_range;
  logic [   INSTANCE_WIDTH-1:0]                                     test_instance;
  logic                                                             result_load;
  logic [    NUM_INSTANCES-1:0][BURST_BANDS-1:0][ WINDOW_WIDTH-1:0] window;
  logic [    NUM_INSTANCES-1:0][BURST_BANDS-1:0][AVERAGE_WIDTH-1:0] latch_previous;
  logic [ BIN_NUMBER_WIDTH-1:0]                                     bin_number;
  logic [    NUM_INSTANCES-1:0][BURST_BANDS-1:0]                    saturated;
  logic [    NUM_INSTANCES-1:0]                                     ready;
  logic [    NUM_INSTANCES-1:0]                                     warming;
  logic [    NUM_INSTANCES-1:0]                                     restart_pending;

  hdq_burst_background u_background (
      .clk             (clk),
      .rst_n           (rst_n_sync),
      .cfg             (cfg),
      .enable          (enable),
      .bin_counts      (bin_counts),
      .window          (window),
      .frozen          (frozen),
      .tests_done      (tests_done),
      .pass_start      (pass_start),
      .pass_busy       (pass_busy),
      .window_step     (window_step),
      .window_step_high(window_step_high),
      .window_level    (window_level),
      .test_slot       (test_slot),
      .test_group      (test_group),
      .test_valid      (test_valid),
      .test_level      (test_level),
      .test_range      (test_range),
      .test_instance   (test_instance),
      .result_load     (result_load),
      .latch_previous  (latch_previous),
      .bin_number      (bin_number),
      .saturated       (saturated),
      .ready           (ready),
      .warming         (warming),
      .restart_pending (restart_pending)
  );

  hdq_burst_windows u_windows (
      .clk       (clk),
      .rst_n     (rst_n_sync),
      .enable    (enable),
      .load      (pass_start),
      .counts    (bin_counts.counts),
      .step      (window_step),
      .step_high (window_step_high),
      .step_level(window_level),
      .window    (window)
  );

  hdq_burst_test u_test (
      .clk            (clk),
      .rst_n          (rst_n_sync),
      .cfg            (cfg),
      .enable         (enable),
      .pass_start     (pass_start),
      .test_slot      (test_slot),
      .test_group     (test_group),
      .test_valid     (test_valid),
      .test_level     (test_level),
      .test_range     (test_range),
      .test_instance  (test_instance),
      .result_load    (result_load),
      .frozen         (frozen),
      .tests_done     (tests_done),
      .window         (window),
      .latch_previous (latch_previous),
      .bin_number     (bin_number),
      .saturated      (saturated),
      .ready          (ready),
      .warming        (warming),
      .restart_pending(restart_pending),
      .result         (result)
  );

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

`ifndef SYNTHESIS
  // Assertions
  localparam int unsigned ResultDelay = RESULT_LATENCY - 1 - COUNT_LATENCY;

  a_trigger_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n_sync) burst_trigger.valid |=> !burst_trigger.valid)
  else $error("hdq_burst: trigger pulse longer than one cycle");

  a_pass_before_boundary :
  assert property (@(posedge clk) disable iff (!rst_n_sync) boundary_next |-> !pass_busy)
  else $error("hdq_burst: engine pass still running at a bin boundary");

  a_result_cycle :
  assert property (@(posedge clk) disable iff (!rst_n_sync || !enable)
      bin_counts.valid |-> ##ResultDelay result.valid)
  else $error("hdq_burst: no result %0d cycles after the counts of a bin", ResultDelay);

  // Cycles since the last counts, stopping at all ones
  localparam int unsigned AgeWidth = $clog2(ResultDelay + 1) + 1;

  logic [AgeWidth-1:0] counts_age;

  always_ff @(posedge clk or negedge rst_n_sync) begin
    if (!rst_n_sync) begin
      counts_age <= '1;
    end else if (bin_counts.valid) begin
      counts_age <= AgeWidth'(1);
    end else if (counts_age != '1) begin
      counts_age <= counts_age + 1'b1;
    end
  end

  a_result_of_counts :
  assert property (@(posedge clk) disable iff (!rst_n_sync) result.valid |-> 32'(counts_age) == ResultDelay)
  else $error("hdq_burst: result %0d cycles after the last counts", $sampled(counts_age));
`endif

endmodule
