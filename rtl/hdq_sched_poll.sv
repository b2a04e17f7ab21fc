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
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      upper[channel] = candidates[channel] && channel > 32'(last);
    end
    return (upper != '0) ? hdq_pkg::lowest_set#(CHANNELS)::index(upper)
                         : hdq_pkg::lowest_set#(CHANNELS)::index(candidates);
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

  // Round-robin order: how many channels lie after the last one served before each channel
  function automatic int unsigned offset(input int unsigned channel,
                                         input logic [ChannelWidth-1:0] last);
    return channel > 32'(last) ? channel - 32'(last) - 1 : channel + CHANNELS - 32'(last) - 1;
  endfunction

  logic [31:0] pick_offset;

  assign pick_offset = offset(32'(pick), last_served);

  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) !pick_valid || current[pick])
  else $error("hdq_sched_poll: picked a channel without a request");
  a_pick_any :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid == (current != '0))
  else $error("hdq_sched_poll: pick valid differs from any request");

  // Service bound per channel: while a channel keeps requesting, fewer than CHANNELS grants
  // go to others before it is served. The distance check makes the bound inductive.
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_service
    logic [ChannelWidth:0] passed_over;
    logic [          31:0] distance;

    assign distance = offset(channel, last_served);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_over <= '0;
      end else if (!current[channel] || (grant && pick_valid && 32'(pick) == channel)) begin
        passed_over <= '0;
      end else if (grant && pick_valid) begin
        passed_over <= passed_over + 1'b1;
      end
    end

    a_pick_first :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(pick_valid && current[channel] && distance < pick_offset))
    else $error("hdq_sched_poll: pick passes over requesting channel %0d", channel);
    a_service_bound :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over) < CHANNELS)
    else $error("hdq_sched_poll: channel %0d passed over %0d times", channel, CHANNELS);
    a_service_distance :
    assert property (@(posedge clk) disable iff (!rst_n) 32'(passed_over) + distance < CHANNELS)
    else
      $error(
          "hdq_sched_poll: channel %0d passed over more often than its distance allows", channel
      );
  end
`endif
  `undef HDQ_POLL_CHECKS

endmodule
