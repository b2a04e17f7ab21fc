// Reset synchronizer: asserts at once, releases on the second clock edge
module hdq_rst_sync #(
    parameter int unsigned STAGES = 2
) (
    input  logic clk,
    input  logic rst_n_async,
    output logic rst_n_sync
);

  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_async) begin
    if (!rst_n_async) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_sync = chain[STAGES-1];

`ifndef SYNTHESIS
  initial begin
    a_stages :
    assert (STAGES >= 2)
    else $error("hdq_rst_sync: at least two stages");
  end
`endif

endmodule
