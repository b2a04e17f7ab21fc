// Top-level testbench of hdq_top
module tb;
  timeunit 1ns; timeprecision 1ps;
  import hdq_tb_pkg::*;
  import hdq_regs_pkg::*;

  localparam realtime ClockPeriod = 2.222ns;
  localparam longint DefaultStallLimit = 200_000;
  localparam longint DefaultBudget = 2_000_000;

  // design ports
  logic                                 clk;
  logic                                 rst_n;
  logic            [         1:0]       instance_id;
  logic            [NumLanes-1:0][13:0] adc_data;
  logic            [NumLanes-1:0]       adc_ovr;
  logic            [NumLanes-1:0]       adc_frame;
  logic            [NumLanes-1:0]       adc_valid;
  logic                                 pps_async;
  logic                                 utc_valid;
  logic            [        31:0]       utc_word;
  logic            [        31:0]       tdata;
  logic                                 tvalid;
  logic                                 tready;
  logic                                 tlast;
  logic                                 irq;

  // burst trigger block: the trigger is 0 unless a test sends one
  burst_feed_t                          burst_feed;
  burst_trigger_t                       burst_trigger;

  // run control
  longint unsigned                      cycle;
  string                                test_name;
  int unsigned                          seed;
  string                                out_dir;
  params_t                              params;
  int                                   inputs_log;
  int                                   packets_log;
  int                                   reads_log;
  int                                   feed_log;
  int                                   errors;
  longint                               stall_limit;
  longint                               cycle_budget;
  longint unsigned                      last_progress;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Power-on reset falls before the first edge, so the asynchronous reset
  // acts on a real edge of rst_n even when the design starts from a random
  // state.
  initial #(ClockPeriod / 4) rst_n = 1'b0;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  hdq_tb_apb_if apb_if (
      .clk  (clk),
      .cycle(cycle)
  );

  hdq_top u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .instance_id  (instance_id),
      .adc_data     (adc_data),
      .adc_ovr      (adc_ovr),
      .adc_frame    (adc_frame),
      .adc_valid    (adc_valid),
      .pps_async    (pps_async),
      .utc_valid    (utc_valid),
      .utc_word     (utc_word),
      .psel         (apb_if.psel),
      .penable      (apb_if.penable),
      .pwrite       (apb_if.pwrite),
      .paddr        (apb_if.paddr),
      .pwdata       (apb_if.pwdata),
      .pstrb        (apb_if.pstrb),
      .pprot        (apb_if.pprot),
      .prdata       (apb_if.prdata),
      .pready       (apb_if.pready),
      .pslverr      (apb_if.pslverr),
      .tdata        (tdata),
      .tvalid       (tvalid),
      .tready       (tready),
      .tlast        (tlast),
      .irq          (irq),
      .burst_feed   (burst_feed),
      .burst_trigger(burst_trigger)
  );

  hdq_tb_adc u_adc (
      .clk      (clk),
      .cycle    (cycle),
      .adc_data (adc_data),
      .adc_ovr  (adc_ovr),
      .adc_frame(adc_frame),
      .adc_valid(adc_valid)
  );

  hdq_tb_time u_time (
      .clk      (clk),
      .cycle    (cycle),
      .log_file (inputs_log),
      .pps_async(pps_async),
      .utc_valid(utc_valid),
      .utc_word (utc_word)
  );

  hdq_tb_sink u_sink (
      .clk     (clk),
      .rst_n   (rst_n),
      .cycle   (cycle),
      .log_file(packets_log),
      .tdata   (tdata),
      .tvalid  (tvalid),
      .tlast   (tlast),
      .tready  (tready)
  );

  hdq_tb_burst u_burst (
      .clk          (clk),
      .cycle        (cycle),
      .inputs_log   (inputs_log),
      .feed_log     (feed_log),
      .burst_feed   (burst_feed),
      .burst_trigger(burst_trigger)
  );

  hdq_tb_cover u_cover (
      .clk    (clk),
      .rst_n  (rst_n),
      .psel   (apb_if.psel),
      .penable(apb_if.penable),
      .pwrite (apb_if.pwrite),
      .paddr  (apb_if.paddr),
      .pwdata (apb_if.pwdata),
      .pstrb  (apb_if.pstrb),
      .prdata (apb_if.prdata),
      .pready (apb_if.pready),
      .pslverr(apb_if.pslverr),
      .tdata  (tdata),
      .tvalid (tvalid),
      .tready (tready),
      .tlast  (tlast),
      .irq    (irq)
  );

  `include "hdq_tb_apb.svh"
  `include "hdq_tb_checks.svh"
  `include "hdq_tb_ops.svh"
  `include "hdq_tb_upsets.svh"
  `include "hdq_tb_spectra.svh"
  `include "hdq_tb_snap.svh"
  `include "tests.svh"

  // watchdog
  always @(posedge clk) begin
    if (u_sink.tvalid && u_sink.tready) last_progress <= cycle;
    if (cycle > last_progress + longint'(stall_limit)) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", stall_limit, cycle);
    end
    if (cycle > longint'(cycle_budget)) begin
      $fatal(1, "watchdog: test %s ran past its budget of %0d cycles", test_name, cycle_budget);
    end
  end

  initial begin
    errors = 0;
    stall_limit = DefaultStallLimit;
    cycle_budget = DefaultBudget;
    last_progress = 0;
    rst_n = 1'b1;
    instance_id = 2'b00;
    burst_trigger = '0;
    apb = new(apb_if);

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "no +seed given");
    if (!$value$plusargs("dir=%s", out_dir)) $fatal(1, "no +dir given");

    params = new();
    if (!params.load({out_dir, "/params.txt"})) begin
      $fatal(1, "cannot read %s/params.txt", out_dir);
    end
    inputs_log  = $fopen({out_dir, "/inputs.log"}, "w");
    packets_log = $fopen({out_dir, "/packets.log"}, "w");
    reads_log   = $fopen({out_dir, "/reads.log"}, "w");
    feed_log    = $fopen({out_dir, "/feed.log"}, "w");
    if (inputs_log == 0 || packets_log == 0 || reads_log == 0 || feed_log == 0) begin
      $fatal(1, "cannot write the logs in %s", out_dir);
    end
    $fdisplay(inputs_log, "# cycle is the clk edge at which the design samples the input");
    $fdisplay(packets_log, "# first_cycle last_cycle words data, cycles are handshake edges");
    $fdisplay(reads_log, "# done_cycle setup_cycle channel flux lost sent resident");
    $fdisplay(feed_log, "# cycle F lane bits, cycle L live, at the burst feed port");

    instance_id = 2'(params.get_or("instance_id", 0));
    $fdisplay(inputs_log, "0 INSTANCE %0d", instance_id);
    for (int lane = 0; lane < NumLanes; lane++) begin
      u_adc.set_skew(lane, int'(params.get_or($sformatf("lane_skew_%0d", lane), 0)));
      $fdisplay(inputs_log, "0 SKEW %0d %0d", lane, u_adc.skew[lane]);
      if (params.exists($sformatf("gap_start_%0d", lane))) begin
        u_adc.set_gap(lane, params.values[$sformatf("gap_start_%0d", lane)], params.get_or(
                      $sformatf("gap_cycles_%0d", lane), 0));
        $fdisplay(inputs_log, "%0d GAP %0d %0d", u_adc.gap_start[lane], lane,
                  u_adc.gap_end[lane] - u_adc.gap_start[lane]);
      end
    end
    if (!u_adc.open({out_dir, "/adc.bin"})) $fatal(1, "cannot read %s/adc.bin", out_dir);
    u_sink.set_seed(seed);
    cycle_budget = params.get_or("cycle_budget", DefaultBudget);
    stall_limit  = params.get_or("stall_limit", DefaultStallLimit);

    $display("tb: test %s seed %0d in %s", test_name, seed, out_dir);
    run_test(test_name);
  end

endmodule
