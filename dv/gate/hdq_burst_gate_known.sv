// Known control outputs of hdq_burst after reset, bound into the netlist of a gate-level run
module hdq_burst_gate_known (
    input logic clk,
    input logic rst_n,
    input logic trigger_valid,
    input logic pready,
    input logic pslverr,
    input logic irq
);

  logic        reset_seen;
  int unsigned checked;

  initial begin
    reset_seen = 1'b0;
    checked = 0;
  end

  // The netlist starts from X, so the check waits for a clock edge that saw
  // rst_n low, then holds on every edge while rst_n stays high
  always @(posedge clk) begin
    if (rst_n === 1'b0) reset_seen <= 1'b1;
    if (reset_seen && rst_n === 1'b1) checked <= checked + 1;
  end

  a_known_after_reset :
  assert property (@(posedge clk) reset_seen && rst_n |-> !$isunknown(
      {trigger_valid, pready, pslverr, irq}
  ))
  else
    $error(
        "gate: unknown control output after reset (trigger %b pready %b pslverr %b irq %b)",
        trigger_valid,
        pready,
        pslverr,
        irq
    );

  final begin
    if (checked == 0) $error("gate: no clock edge after reset was checked");
    else $display("gate: control outputs known on %0d edges after reset", checked);
  end

endmodule

// The netlist flattens the trigger struct, whose valid bit is its top bit
bind hdq_burst hdq_burst_gate_known u_gate_known (
    .clk          (clk),
    .rst_n        (rst_n),
    .trigger_valid(burst_trigger[$bits(burst_trigger)-1]),
    .pready       (pready),
    .pslverr      (pslverr),
    .irq          (irq)
);
