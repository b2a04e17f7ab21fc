// Burst feed and trigger monitor at one instance's ports
module hdq_tb_burst
  import hdq_pkg::*;
(
    input logic                               clk,
    input longint unsigned                    cycle,
    input int                                 inputs_log,
    input int                                 feed_log,
    input hdq_burst_feed_t                    burst_feed,
    input hdq_burst_trigger_t                 burst_trigger
);
  timeunit 1ns; timeprecision 1ps;

  localparam int LaneBits = $bits(hdq_burst_report_t) * NUM_LANES;

  logic [LaneBits-1:0] last_lanes;
  logic last_live;
  bit started;
  longint unsigned triggers;
  longint unsigned reports;
  int errors;

  initial begin
    last_lanes = '0;
    last_live = 1'b0;
    started = 1'b0;
    triggers = 0;
    reports = 0;
    errors = 0;
  end

  // The feed log holds every cycle with a valid lane or a change of the lane
  // bits, and every change of live. The first two edges are left out, because
  // a design started from a random state clears only at the first edge.
  always @(posedge clk) begin
    logic [LaneBits-1:0] lanes;
    bit any_valid;
    if (feed_log != 0 && cycle >= 2) begin
      if ($isunknown(burst_feed)) begin
        $fdisplay(feed_log, "%0d X", cycle);
      end else begin
        lanes = burst_feed.lane;
        any_valid = 1'b0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (burst_feed.lane[lane].valid) begin
            any_valid = 1'b1;
            reports++;
          end
        end
        if (!started || burst_feed.live != last_live) begin
          $fdisplay(feed_log, "%0d L %0d", cycle, burst_feed.live);
        end
        if (any_valid || lanes != last_lanes) $fdisplay(feed_log, "%0d F %0h", cycle, lanes);
        last_lanes = lanes;
        last_live  = burst_feed.live;
        started    = 1'b1;
      end
    end
  end

  // Triggers as the instance samples them, from the third edge on like the feed
  always @(posedge clk) begin
    if (cycle >= 2 && $isunknown(burst_trigger.valid)) begin
      $error("burst: unknown trigger valid at cycle %0d", cycle);
      errors++;
    end else if (cycle >= 2 && burst_trigger.valid === 1'b1) begin
      triggers++;
      if (inputs_log != 0) begin
        $fdisplay(inputs_log, "%0d BURST %02h %1h %1h %1h", cycle, burst_trigger.number,
                  burst_trigger.level, burst_trigger.range_index, burst_trigger.instances);
      end
    end
  end

  // The edge in progress may not be logged yet, so the log ends at the one before
  function automatic void end_log();
    if (feed_log != 0) $fdisplay(feed_log, "%0d END", cycle - 1);
  endfunction

endmodule
