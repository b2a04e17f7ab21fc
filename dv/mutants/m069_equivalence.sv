// Check of m069, bound into the snapshot decision: the count under a new prescale is loaded
// at a prescale start or a fill start before the step that prepares its combine, or a new
// active prescale, reads it
module m069_equivalence
  import hdq_pkg::*;
(
    input logic                           clk,
    input logic                           rst_n,
    input logic [SNAP_PRESCALE_WIDTH-1:0] prescale_active,
    input logic                           prescale_start,
    input logic                           fill_now,
    input logic                           active_change,
    input logic                           combine
);

  logic started;
  logic loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started <= 1'b0;
      loaded  <= 1'b0;
    end else begin
      started <= started || prescale_start;
      loaded  <= loaded || prescale_start || fill_now;
    end
  end

  // Control changes the active prescale only by a COMMIT, which it holds with a prescale
  // start, so the prescale keeps its reset value up to the first start
  always_comb begin
    if (!started) begin
      assume (prescale_active == SNAP_CFG_RESET.prescale);
    end
  end

  always_comb begin
    if (rst_n && (active_change || combine)) begin
      assert (loaded);
    end
  end

endmodule

bind hdq_snap_decide m069_equivalence u_m069_equivalence (
    .clk            (clk),
    .rst_n          (rst_n),
    .prescale_active(prescale_active),
    .prescale_start (prescale_start),
    .fill_now       (fill_now),
    .active_change  (active_change),
    .combine        (change_state == CHANGE_PREPARE)
);
