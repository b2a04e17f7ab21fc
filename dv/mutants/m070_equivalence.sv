// Check of m070, bound into control: the prescale sent to the snapshot unit is loaded at the
// start of a COMMIT hold before its start pulse, the only time the unit reads it
module m070_equivalence (
    input logic clk,
    input logic rst_n,
    input logic hold_start,
    input logic prescale_start
);

  // Reset in the first cycle, so the proof covers only the states reachable from reset
  logic first = 1'b1;
  logic loaded;

  always_ff @(posedge clk) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_n);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (hold_start) begin
      loaded <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && prescale_start) begin
      assert (loaded);
    end
  end

endmodule

bind hdq_ctrl m070_equivalence u_m070_equivalence (
    .clk           (clk),
    .rst_n         (rst_n),
    .hold_start    (hold_start),
    .prescale_start(snap_prescale.start)
);
