// Known control outputs of hdq_top after reset, bound into the netlist of a gate-level run
module hdq_gate_known #(
    parameter int FeedWidth = 53,
    parameter int Lanes     = 4
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [FeedWidth-1:0] burst_feed,
    input logic                 tvalid,
    input logic                 tlast,
    input logic                 pready,
    input logic                 pslverr,
    input logic                 irq
);

  // The netlist flattens the burst feed: live on top, then one entry a lane
  // with its valid bit on top
  localparam int EntryWidth = (FeedWidth - 1) / Lanes;

  logic                  reset_seen;
  int unsigned           checked;
  logic        [Lanes:0] feed_control;

  always_comb begin
    feed_control[Lanes] = burst_feed[FeedWidth-1];
    for (int lane = 0; lane < Lanes; lane++) begin
      feed_control[lane] = burst_feed[(lane+1)*EntryWidth-1];
    end
  end

  initial begin
    reset_seen = 1'b0;
    checked = 0;
  end

  // The netlist starts from X, so the check waits for a clock edge that saw
  // rst_n low. From the first edge that samples rst_n high it holds on every
  // edge while rst_n stays high.
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_n === 1'b1) checked <= checked + 1;
  end

  a_known_after_reset :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {tvalid, tlast, pready, pslverr, irq, feed_control}
  ))
  else
    $error(
        "gate: unknown control output after reset (tvalid %b tlast %b pready %b pslverr %b irq %b live and feed valid %b)",
        tvalid,
        tlast,
        pready,
        pslverr,
        irq,
        feed_control
    );

  // A run that never left reset has checked nothing
  final begin
    if (checked == 0) $error("gate: no clock edge after reset was checked");
    else $display("gate: control outputs known on %0d edges after reset", checked);
  end

endmodule

bind hdq_top hdq_gate_known #(
    .FeedWidth($bits(burst_feed))
) u_gate_known (
    .clk       (clk),
    .rst_n     (rst_n),
    .burst_feed(burst_feed),
    .tvalid    (tvalid),
    .tlast     (tlast),
    .pready    (pready),
    .pslverr   (pslverr),
    .irq       (irq)
);
