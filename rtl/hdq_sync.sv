// Two-flop synchronizer for one asynchronous level
module hdq_sync #(
    parameter int unsigned STAGES = 2,
    parameter logic RESET_VALUE = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic async_in,
    output logic sync_out
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chain <= {STAGES{RESET_VALUE}};
    end else begin
      chain <= {chain[STAGES-2:0], async_in};
    end
  end

  assign sync_out = chain[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("hdq_sync: at least two stages");
  end
`endif

endmodule
