// Round-robin choice of the next channel with a resident event, after the last one served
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

  logic [ChannelWidth-1:0] last_served;
  logic [    CHANNELS-1:0] after_last;
  logic [    CHANNELS-1:0] upper;

  // Channels above the last one served come first, then the wrap
  always_comb begin
    for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
      after_last[channel] = channel > 32'(last_served);
    end
  end

  assign upper = request & after_last;
  assign pick_valid = request != '0;

  always_comb begin
    pick = '0;
    for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
      if (request[channel]) begin
        pick = ChannelWidth'(channel);
      end
    end
    if (upper != '0) begin
      for (int channel = CHANNELS - 1; channel >= 0; channel--) begin
        if (upper[channel]) begin
          pick = ChannelWidth'(channel);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_served <= ChannelWidth'(CHANNELS - 1);
    end else if (grant && pick_valid) begin
      last_served <= pick;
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
    end else if (!request[watched] || (grant && pick_valid && pick == watched)) begin
      passed_over <= '0;
    end else if (grant && pick_valid) begin
      passed_over <= passed_over + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      f_bound : assert property (32'(passed_over) < CHANNELS);
      f_distance : assert property (32'(passed_over) + 32'(distance) < CHANNELS);
      f_pick : assert property (!pick_valid || request[pick]);
      c_longest_wait :
      cover property (32'(passed_over) == CHANNELS - 1 && grant && pick == watched);
    end
  end
`elsif SYNTHESIS
`else
  a_pick_requested :
  assert property (@(posedge clk) disable iff (!rst_n) pick_valid |-> request[pick])
  else $error("hdq_sched_poll: picked a channel without a request");
`endif

endmodule
