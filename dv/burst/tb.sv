// Testbench of the burst trigger block, driving the four instances' feeds from a file
module tb;
  timeunit 1ns; timeprecision 1ps;
  import hdq_tb_pkg::*;
  import burst_tb_pkg::*;

  localparam realtime ClockPeriod = 2.222ns;
  localparam int FeedWords = 10;
  localparam longint DefaultBudget = 20_000_000;

  // design ports
  logic                                          clk;
  logic                                          rst_n;
  feed_t              [      Instances-1:0]      burst_feed;
  trigger_t                                      burst_trigger;
  logic                                          irq;

  // run control
  longint unsigned                               cycle;
  string                                         test_name;
  int unsigned                                   seed;
  string                                         out_dir;
  params_t                                       params;
  int                                            inputs_log;
  int                                            outputs_log;
  int                                            errors;
  longint                                        cycle_budget;

  // reset window: the monitors expect a quiet block from reset_from to reset_until
  longint unsigned                               reset_from;
  longint unsigned                               reset_until;
  longint unsigned                               last_reset_release;
  bit                                            out_of_reset;

  initial begin
    clk = 1'b0;
    forever #(ClockPeriod / 2) clk = ~clk;
  end

  // Power-on reset falls before the first edge, so the asynchronous reset
  // acts on a real edge of rst_n from a random start state. rst_n starts at 1,
  // since a random start of 0 would give no falling edge.
  initial begin
    rst_n = 1'b1;
    #(ClockPeriod / 4) rst_n = 1'b0;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  hdq_tb_apb_if apb_if (
      .clk  (clk),
      .cycle(cycle)
  );

  hdq_burst u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .burst_feed   (burst_feed),
      .burst_trigger(burst_trigger),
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
      .irq          (irq)
  );

  // Feed driver. Each record of feed.bin holds the port value of one cycle
  // in which an entry is valid or live changes, and in bits 31:8 of its second
  // word the number of cycles after it that keep the value. Between records
  // the lanes are idle and live holds.
  int                                            feed_file;
  logic               [                    31:0] feed_record      [FeedWords];
  bit                                            feed_more;
  longint unsigned                               feed_next;
  longint unsigned                               feed_records;
  longint unsigned                               feed_hold;
  logic               [       Instances-1:0] feed_live;

  function automatic void feed_fetch();
    int got;
    got = $fread(feed_record, feed_file);
    if (got == 0) begin
      feed_more = 1'b0;
      return;
    end
    if (got != 4 * FeedWords) begin
      fail($sformatf("feed.bin ends inside a record (%0d bytes)", got));
      feed_more = 1'b0;
      return;
    end
    if (longint'(feed_record[0]) <= longint'(feed_next + feed_hold) && feed_records > 0) begin
      fail($sformatf("feed.bin record for cycle %0d after cycle %0d", feed_record[0], feed_next));
    end
    feed_more = 1'b1;
    feed_next = longint'(feed_record[0]);
  endfunction

  // The value driven after edge c is sampled at edge c + 1. Idle cycles
  // after an idle cycle leave the port as it is.
  bit feed_idle = 1'b1;

  always @(posedge clk) begin
    feed_t [Instances-1:0] next;
    int index;
    logic [15:0] entry;
    if (feed_more && feed_next < cycle + 1) begin
      fail($sformatf("feed record for cycle %0d was missed", feed_next));
      feed_fetch();
    end
    if (feed_more && feed_next == cycle + 1) begin
      feed_live = feed_record[1][Instances-1:0];
      feed_hold = longint'(feed_record[1][31:8]);
      for (int instance_index = 0; instance_index < Instances; instance_index++) begin
        next[instance_index].live = feed_live[instance_index];
        for (int lane = 0; lane < Lanes; lane++) begin
          index = instance_index * Lanes + lane;
          entry = 16'(feed_record[2+index/2] >> (16 * (index % 2)));
          next[instance_index].lane[lane] = entry[12:0];
        end
      end
      feed_records++;
      feed_fetch();
      burst_feed <= next;
      feed_idle = 1'b0;
    end else if (feed_hold > 0) begin
      feed_hold--;
    end else if (!feed_idle) begin
      for (int instance_index = 0; instance_index < Instances; instance_index++) begin
        next[instance_index] = '0;
        next[instance_index].live = feed_live[instance_index];
      end
      burst_feed <= next;
      feed_idle = 1'b1;
    end
  end

  // Trigger and interrupt monitor
  typedef struct {
    longint unsigned cycle;
    trigger_t value;
  } pulse_t;

  pulse_t                                        pulses           [$];
  int unsigned                                   pulses_since_reset;
  logic                                          irq_last;
  logic                                          valid_last;
  // irq of the last IrqHistory edges, for the reads' check
  localparam int IrqHistory = 64;
  logic                                          irq_at           [IrqHistory];
  longint unsigned                               irq_at_cycle     [IrqHistory];

  // At power-on the edge-triggered model of the asynchronous reset clears a flop
  // whose reset synchronizer starts at 0 only on the first clock edge, so the
  // outputs are checked from the edge after it. Later resets are checked from
  // their first edge.
  always @(posedge clk) begin
    if (cycle >= reset_from && cycle <= reset_until && (out_of_reset || cycle > reset_from)) begin
      if (burst_trigger.valid !== 1'b0) fail("burst_trigger valid during the block's reset");
      if (apb_if.pready !== 1'b0) fail("PREADY high during the block's reset");
      if (out_of_reset && irq !== 1'b0) fail("irq not low during the block's reset");
    end
    if (out_of_reset && cycle > reset_until) begin
      if ($isunknown(burst_trigger.valid)) fail("burst_trigger valid unknown");
      if ($isunknown(irq)) fail("irq unknown");
      if (burst_trigger.valid === 1'b1) begin
        if ($isunknown(burst_trigger)) fail("burst_trigger fields unknown in a pulse");
        if (valid_last === 1'b1) fail("burst_trigger valid for two cycles in a row");
        if (pulses_since_reset > 0 &&
            burst_trigger.number != 8'(pulses[$].value.number + 1)) begin
          fail($sformatf("trigger number %0d after %0d", burst_trigger.number,
                         pulses[$].value.number));
        end
        if (pulses_since_reset == 0 && burst_trigger.number != 0) begin
          fail($sformatf("first trigger after reset has number %0d", burst_trigger.number));
        end
        if (burst_trigger.level > 4'(Levels - 1)) fail("trigger level above 9");
        pulses.push_back('{cycle, burst_trigger});
        pulses_since_reset++;
        $fdisplay(outputs_log, "%0d TRIG %0d %0d %0d %0d", cycle, burst_trigger.number,
                  burst_trigger.level, burst_trigger.range_index, burst_trigger.instances);
      end
    end
    // the block's reset clears IRQ_STATUS at once, so irq is logged through it
    if (out_of_reset) begin
      if (irq !== irq_last) begin
        $fdisplay(outputs_log, "%0d IRQ %0d", cycle, irq);
        irq_last = irq;
      end
      irq_at[cycle%IrqHistory] = irq;
      irq_at_cycle[cycle%IrqHistory] = cycle;
    end
    valid_last = burst_trigger.valid;
  end

  `include "burst_tb_apb.svh"
  `include "burst_tb_ops.svh"
  `include "burst_tb_upsets.svh"
  `include "tests.svh"

  // watchdog
  always @(posedge clk) begin
    if (cycle > longint'(cycle_budget)) begin
      $fatal(1, "watchdog: test %s ran past its budget of %0d cycles", test_name, cycle_budget);
    end
  end

  initial begin
    errors = 0;
    rst_n = 1'b1;
    reset_from = 0;
    reset_until = 0;
    out_of_reset = 1'b0;
    irq_last = 1'b0;
    valid_last = 1'b0;
    pulses_since_reset = 0;
    feed_live = '0;
    feed_records = 0;
    feed_hold = 0;
    feed_next = 0;
    feed_more = 1'b0;
    burst_feed = '0;
    apb = new(apb_if);

    if (!$value$plusargs("test=%s", test_name)) $fatal(1, "no +test given");
    if (!$value$plusargs("seed=%d", seed)) $fatal(1, "no +seed given");
    if (!$value$plusargs("dir=%s", out_dir)) $fatal(1, "no +dir given");

    params = new();
    if (!params.load({out_dir, "/params.txt"})) $fatal(1, "cannot read %s/params.txt", out_dir);
    inputs_log  = $fopen({out_dir, "/inputs.log"}, "w");
    outputs_log = $fopen({out_dir, "/outputs.log"}, "w");
    if (inputs_log == 0 || outputs_log == 0) $fatal(1, "cannot write the logs in %s", out_dir);
    feed_file = $fopen({out_dir, "/feed.bin"}, "rb");
    if (feed_file == 0) $fatal(1, "cannot read %s/feed.bin", out_dir);
    $fdisplay(inputs_log, "# cycle is the clk edge at which the design samples the input");
    $fdisplay(outputs_log, "# cycle is the clk edge at which the output was sampled");
    feed_fetch();
    cycle_budget = params.get_or("cycle_budget", DefaultBudget);

    $display("tb: test %s seed %0d in %s", test_name, seed, out_dir);
    run_test(test_name);
  end

endmodule
