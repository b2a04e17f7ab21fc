// Round-robin choice of the next channel with a resident event, after the last one served.
// The choice is registered: request gives the channels that will have an event next cycle,
// and pick_valid and pick name next cycle's choice among them.
module hdq_sched_poll #(
    parameter int unsigned CHANNELS = 16,
    localparam int unsigned ChannelWidth = $clog2(CHANNELS)
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic [    CHANNELS-1:0] request,
    input  logic                    grant,
    output logic                    pick_valid,
    output logic [ChannelWidth-1:0] pick
);

  // Channels above the last one served come first, then the wrap
  function automatic logic [ChannelWidth-1:0] choose(input logic [CHANNELS-1:0] candidates,
                                                     input logic [ChannelWidth-1:0] last);
    logic [CHANNELS-1:0] upper;
    logic [ChannelWidth-1:0] chosen;
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      upper[channel] = candidates[channel] && channel > 32'(last);
    end
    chosen = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (candidates[channel]) begin
        chosen = ChannelWidth'(channel);
      end
    end
    if (upper != '0) begin
      for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
        if (upper[channel]) begin
          chosen = ChannelWidth'(channel);
        end
      end
    end
    return chosen;
  endfunction

  logic [ChannelWidth-1:0] last_served;
  logic [ChannelWidth-1:0] next_served;

  assign next_served = (grant && pick_valid) ? pick : last_served;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= ChannelWidth'(CHANNELS - 1);
      pick_valid  <= 1'b0;
      pick        <= '0;
    end else begin
      last_served <= next_served;
      pick_valid  <= request != '0;
      pick        <= choose(request, next_served);
    end
  end

  // The checks run in simulation and in the proofs, which read the design for synthesis
`ifndef SYNTHESIS
  `define HDQ_POLL_CHECKS
`elsif FORMAL
  `define HDQ_POLL_CHECKS
`endif

`ifdef HDQ_POLL_CHECKS
  // Requests as they stand this cycle
  logic [CHANNELS-1:0] current;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current <= '0;
    end else begin
      current <= request;
    end
  end

`ifdef FORMAL
  // Service bound: while a watched channel keeps requesting, fewer than CHANNELS grants go
  // to others before it is served. The distance term makes the bound inductive.
  logic [ChannelWidth-1:0] watched;
  logic [ChannelWidth:0] passed_over;
  logic [ChannelWidth:0] distance;

  logic started;

  // The watched channel is an arbitrary constant: a flop with a free initial value
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_ff @(posedge clk) watched <= watched;
  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  assign distance = (ChannelWidth + 1)'(ChannelWidth'(watched - last_served - ChannelWidth'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      passed_over <= '0;
    end else if (!current[watched] || (grant && pick_valid && pick == watched)) begin
      passed_over <= '0;
    end else if (grant && pick_valid) begin
      passed_over <= passed_over + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_bound : assert property (32'(passed_over) < CHANNELS);
      f_distance : assert property (32'(passed_over) + 32'(distance) < CHANNELS);
      f_pick : assert property (!pick_valid || current[pick]);
      f_registered :
      assert property (pick_valid == (current != '0) && pick == choose(current, last_served));
      c_longest_wait :
      cover property (32'(passed_over) == CHANNELS - 1 && grant && pick == watched);
    end
  end
`else
  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> current[pick])
  else $error("hdq_sched_poll: picked a channel without a request");
  a_pick_round_robin :
  assert property (@(posedge clk) disable iff (!rst_n) pick == choose(current, last_served))
  else $error("hdq_sched_poll: pick %0d is not the next after %0d", pick, last_served);
`endif
`endif
  `undef HDQ_POLL_CHECKS

endmodule
