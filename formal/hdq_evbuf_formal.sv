// Proof harness of the event buffer: every channel enqueues numbered events and must get
// them back once each, in order, on its own list
module hdq_evbuf_formal
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES  = 16,
    parameter int unsigned CHANNELS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     enq_valid,
    input logic [CHANNEL_WIDTH-1:0] enq_channel,
    input logic                     deq_valid,
    input logic [CHANNEL_WIDTH-1:0] deq_channel,
    input logic                     flush
);

  localparam int unsigned CountWidth = $clog2(ENTRIES) + 1;
  localparam int unsigned SeqWidth = 8;

  // Narrow events keep the proof small: the channel and a sequence number
  typedef struct packed {
    logic [CHANNEL_WIDTH-1:0] channel;
    logic [SeqWidth-1:0]      seq;
  } tag_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    tag_t                     event_data;
  } enq_req_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    logic                     uncorrectable;
    tag_t                     event_data;
  } deq_rsp_t;

  enq_req_t enq_req;
  hdq_deq_req_t deq_req;
  deq_rsp_t deq_rsp;
  logic enq_ready;
  logic deq_ready;
  logic ready;
  logic list_reset;
  logic single_error;
  logic double_error;
  logic [CountWidth-1:0] free_count;
  logic [CHANNELS-1:0][CountWidth-1:0] list_count;

  logic [CHANNELS-1:0][SeqWidth-1:0] seq_in;
  logic [CHANNELS-1:0][SeqWidth-1:0] seq_out;
  logic [CHANNELS-1:0][1:0] in_flight;
  logic started;
  logic enq_fire;
  logic deq_fire;

  // Reset at the start only
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
    assume (32'(enq_channel) < CHANNELS);
    assume (32'(deq_channel) < CHANNELS);
    assume (!deq_valid || list_count[deq_channel] != '0);
  end

  // Numbered events
  always_comb begin
    enq_req = '0;
    enq_req.valid = enq_valid;
    enq_req.channel = enq_channel;
    enq_req.event_data.channel = enq_channel;
    enq_req.event_data.seq = seq_in[enq_channel];
    deq_req = '0;
    deq_req.valid = deq_valid;
    deq_req.channel = deq_channel;
  end

  assign enq_fire = enq_valid && enq_ready;
  assign deq_fire = deq_valid && deq_ready;

  hdq_evbuf #(
      .ENTRIES  (ENTRIES),
      .CHANNELS (CHANNELS),
      .enq_req_t(enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(deq_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .enq_req     (enq_req),
      .enq_ready   (enq_ready),
      .deq_req     (deq_req),
      .deq_ready   (deq_ready),
      .deq_rsp     (deq_rsp),
      .flush       (flush),
      .ready       (ready),
      .free_count  (free_count),
      .list_count  (list_count),
      .list_reset  (list_reset),
      .single_error(single_error),
      .double_error(double_error)
  );

  // Scoreboard
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_in <= '0;
      seq_out <= '0;
      in_flight <= '0;
    end else begin
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        if (flush) begin
          seq_out[channel]   <= seq_in[channel];
          in_flight[channel] <= '0;
        end else begin
          if (enq_fire && 32'(enq_channel) == channel) begin
            seq_in[channel] <= seq_in[channel] + SeqWidth'(1);
          end
          if (deq_rsp.valid && 32'(deq_rsp.channel) == channel) begin
            seq_out[channel] <= seq_out[channel] + SeqWidth'(1);
          end
          in_flight[channel] <= in_flight[channel] +
              2'(deq_fire && 32'(deq_channel) == channel) -
              2'(deq_rsp.valid && 32'(deq_rsp.channel) == channel);
        end
      end
    end
  end

  logic flushed;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flushed <= 1'b0;
    end else if (flush) begin
      flushed <= 1'b1;
    end
  end

  // Properties
  always_ff @(posedge clk) begin
    if (rst_n) begin
      assert (!list_reset && !single_error && !double_error);
      assert (!(enq_ready && deq_ready));
      if (deq_rsp.valid) begin
        assert (!deq_rsp.uncorrectable);
        assert (deq_rsp.event_data.channel == deq_rsp.channel);
        assert (deq_rsp.event_data.seq == seq_out[deq_rsp.channel]);
      end
      for (int unsigned channel = 0; channel < CHANNELS; channel++) begin
        assert (32'(list_count[channel]) + 32'(in_flight[channel]) ==
            32'(SeqWidth'(seq_in[channel] - seq_out[channel])));
      end
      if (ready) begin
        assert (32'(free_count) + 32'(list_count[0]) + 32'(list_count[1]) + 32'(list_count[2]) +
            32'(list_count[3]) == ENTRIES);
      end
    end
  end

  // Reachability
  always_ff @(posedge clk) begin
    if (rst_n) begin
      cover (deq_rsp.valid && seq_out[deq_rsp.channel] == SeqWidth'(3));
      cover (ready && free_count == '0);
      cover (deq_rsp.valid && flushed);
    end
  end

endmodule
