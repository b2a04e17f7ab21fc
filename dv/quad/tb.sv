// Four instances and the burst trigger block, driven at ADC level
module tb;
  timeunit 1ns; timeprecision 1ps;
  import hdq_tb_pkg::*;
  import hdq_regs_pkg::*;
  import hdq_quad_pkg::*;

  localparam realtime ClockPeriod = 2.222ns;
  localparam longint DefaultStallLimit = 200_000;
  localparam longint DefaultBudget = 400_000;
  // APB port of the block, after the four instances
  localparam int BlockPort = NumInstances;

  // design ports
  logic                                                      clk;
  logic                        [NumInstances-1:0]            rst_n;
  logic                                                      block_rst_n;
  hdq_pkg::hdq_burst_feed_t    [NumInstances-1:0]            burst_feed;
  hdq_pkg::hdq_burst_trigger_t                               burst_trigger;
  logic                        [NumInstances-1:0][     31:0] tdata;
  logic                        [NumInstances-1:0]            tvalid;
  logic                        [NumInstances-1:0]            tready;
  logic                        [NumInstances-1:0]            tlast;
  logic                        [NumInstances-1:0]            irq;
  logic                                                      block_irq;
  logic                                                      pps_async;
  logic                                                      utc_valid;
  logic                                                [31:0]     utc_word;

  // run control
  longint unsigned                                           cycle;
  string                                                     test_name;
  int unsigned                                               seed;
  string                                                     out_dir;
  params_t                                                   params;
  int                                                        inputs_log   [NumInstances];
  int                                                        packets_log  [NumInstances];
  int                                                        reads_log    [NumInstances];
  int                                                        feed_log     [NumInstances];
  int                                                        block_log;
  int                                                        errors;
  longint                                                    stall_limit;
  longint                                                    cycle_budget;
  longint unsigned                                           last_progress;
  apb_master_t                                               apb          [NumInstances+1];

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Power-on reset of every instance and the block, before the first edge
  initial begin
    #(ClockPeriod / 4);
    rst_n = '0;
    block_rst_n = 1'b0;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  hdq_tb_apb_if apb_if[NumInstances+1] (
      .clk  (clk),
      .cycle(cycle)
  );

  for (genvar index = 0; index < NumInstances; index++) begin : g_inst
    logic [NumLanes-1:0][13:0] adc_data;
    logic [NumLanes-1:0]       adc_ovr;
    logic [NumLanes-1:0]       adc_frame;
    logic [NumLanes-1:0]       adc_valid;

    hdq_top u_dut (
        .clk          (clk),
        .rst_n        (rst_n[index]),
        .instance_id  (2'(index)),
        .adc_data     (adc_data),
        .adc_ovr      (adc_ovr),
        .adc_frame    (adc_frame),
        .adc_valid    (adc_valid),
        .pps_async    (pps_async),
        .utc_valid    (utc_valid),
        .utc_word     (utc_word),
        .psel         (apb_if[index].psel),
        .penable      (apb_if[index].penable),
        .pwrite       (apb_if[index].pwrite),
        .paddr        (apb_if[index].paddr),
        .pwdata       (apb_if[index].pwdata),
        .pstrb        (apb_if[index].pstrb),
        .pprot        (apb_if[index].pprot),
        .prdata       (apb_if[index].prdata),
        .pready       (apb_if[index].pready),
        .pslverr      (apb_if[index].pslverr),
        .tdata        (tdata[index]),
        .tvalid       (tvalid[index]),
        .tready       (tready[index]),
        .tlast        (tlast[index]),
        .irq          (irq[index]),
        .burst_feed   (burst_feed[index]),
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

    hdq_tb_sink u_sink (
        .clk     (clk),
        .rst_n   (rst_n[index]),
        .cycle   (cycle),
        .log_file(packets_log[index]),
        .tdata   (tdata[index]),
        .tvalid  (tvalid[index]),
        .tlast   (tlast[index]),
        .tready  (tready[index])
    );

    hdq_tb_burst u_monitor (
        .clk          (clk),
        .cycle        (cycle),
        .inputs_log   (inputs_log[index]),
        .feed_log     (feed_log[index]),
        .burst_feed   (burst_feed[index]),
        .burst_trigger(burst_trigger)
    );
  end

  // One PPS and UTC source for the four instances, as on the ASIC. The
  // operations log its edges in every input log, so it keeps no log of its own.
  hdq_tb_time u_time (
      .clk      (clk),
      .cycle    (cycle),
      .log_file (0),
      .pps_async(pps_async),
      .utc_valid(utc_valid),
      .utc_word (utc_word)
  );

  hdq_burst u_burst (
      .clk          (clk),
      .rst_n        (block_rst_n),
      .burst_feed   (burst_feed),
      .burst_trigger(burst_trigger),
      .psel         (apb_if[BlockPort].psel),
      .penable      (apb_if[BlockPort].penable),
      .pwrite       (apb_if[BlockPort].pwrite),
      .paddr        (apb_if[BlockPort].paddr),
      .pwdata       (apb_if[BlockPort].pwdata),
      .pstrb        (apb_if[BlockPort].pstrb),
      .pprot        (apb_if[BlockPort].pprot),
      .prdata       (apb_if[BlockPort].prdata),
      .pready       (apb_if[BlockPort].pready),
      .pslverr      (apb_if[BlockPort].pslverr),
      .irq          (block_irq)
  );

  `include "quad_ops.svh"
  `include "quad_tests.svh"

  // The block's trigger output, one line a trigger. The first two edges are
  // left out, as in the monitors.
  always @(posedge clk) begin
    if (cycle >= 2 && $isunknown(burst_trigger.valid)) begin
      fail("burst_trigger.valid unknown");
    end else if (cycle >= 2 && burst_trigger.valid === 1'b1 && block_log != 0) begin
      $fdisplay(block_log, "%0d BURST %02h %1h %1h %1h", cycle, burst_trigger.number,
                burst_trigger.level, burst_trigger.range_index, burst_trigger.instances);
    end
  end

  // watchdog
  always @(posedge clk) begin
    for (int index = 0; index < NumInstances; index++) begin
      if (tvalid[index] && tready[index]) last_progress <= cycle;
    end
    if (cycle > last_progress + longint'(stall_limit)) begin
      $fatal(1, "watchdog: no progress for %0d cycles at cycle %0d", stall_limit, cycle);
    end
    if (cycle > longint'(cycle_budget)) begin
      $fatal(1, "watchdog: test %s ran past its budget of %0d cycles", test_name, cycle_budget);
    end
  end

  initial begin
    string folder;
    errors = 0;
    stall_limit = DefaultStallLimit;
    cycle_budget = DefaultBudget;
    last_progress = 0;
    rst_n = '1;
    block_rst_n = 1'b1;
    block_log = 0;
    foreach (inputs_log[index]) begin
      inputs_log[index]  = 0;
      packets_log[index] = 0;
      reads_log[index]   = 0;
      feed_log[index]    = 0;
    end
    apb[0] = new(apb_if[0]);
    apb[1] = new(apb_if[1]);
    apb[2] = new(apb_if[2]);
    apb[3] = new(apb_if[3]);
    apb[BlockPort] = new(apb_if[BlockPort]);

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "no +seed given");
    if (!$value$plusargs("dir=%s", out_dir)) $fatal(1, "no +dir given");

    params = new();
    if (!params.load({out_dir, "/params.txt"})) $fatal(1, "cannot read %s/params.txt", out_dir);
    for (int index = 0; index < NumInstances; index++) begin
      folder = $sformatf("%s/inst%0d", out_dir, index);
      inputs_log[index]  = $fopen({folder, "/inputs.log"}, "w");
      packets_log[index] = $fopen({folder, "/packets.log"}, "w");
      reads_log[index]   = $fopen({folder, "/reads.log"}, "w");
      feed_log[index]    = $fopen({folder, "/feed.log"}, "w");
      if (inputs_log[index] == 0 || packets_log[index] == 0 || reads_log[index] == 0 ||
          feed_log[index] == 0) begin
        $fatal(1, "cannot write the logs in %s", folder);
      end
      $fdisplay(inputs_log[index], "# cycle is the clk edge at which the design samples the input");
      $fdisplay(packets_log[index], "# first_cycle last_cycle words data, cycles are handshake edges");
      $fdisplay(reads_log[index], "# done_cycle setup_cycle channel flux lost sent resident");
      $fdisplay(feed_log[index], "# cycle F lane bits, cycle L live, at the instance's port");
      $fdisplay(inputs_log[index], "0 INSTANCE %0d", index);
    end
    block_log = $fopen({out_dir, "/block/inputs.log"}, "w");
    if (block_log == 0) $fatal(1, "cannot write %s/block/inputs.log", out_dir);
    $fdisplay(block_log, "# cycle is the clk edge at which the block samples the input");

    setup_adcs();
    cycle_budget = params.get_or("cycle_budget", DefaultBudget);
    stall_limit  = params.get_or("stall_limit", DefaultStallLimit);

    $display("tb: test %s seed %0d in %s", test_name, seed, out_dir);
    run_test(test_name);
  end

endmodule
