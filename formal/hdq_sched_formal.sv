// Proof harness of the round-robin poll, whose own assertions carry the service bound
module hdq_sched_formal #(
    parameter int unsigned CHANNELS = 16,
    localparam int unsigned ChannelWidth = $clog2(CHANNELS)
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] request,
    input logic                grant
);

  logic                    pick_valid;
  logic [ChannelWidth-1:0] pick;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  hdq_sched_poll #(
      .CHANNELS(CHANNELS)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (request),
      .grant     (grant),
      .pick_valid(pick_valid),
      .pick      (pick)
  );

  // Longest wait of each channel: every other channel served once before it
  logic [CHANNELS-1:0] longest_wait;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_wait
    assign longest_wait[channel] = 32'(u_dut.g_service[channel].passed_over) == CHANNELS - 1 &&
        grant && pick_valid && 32'(pick) == channel;

    c_longest_wait :
    cover property (@(posedge clk) disable iff (!rst_n) longest_wait[channel]);
  end

endmodule
