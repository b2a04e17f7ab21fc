// Flags of a record's status word and the cycle from which the record may be offered.
// Each flag source keeps its last runs, and a run that touches the record's window sets the
// flag of every capture channel it concerns. The window runs from the record's first sample
// to e = max(l, D), and the record is offered from M(e) + 20 on, once every flag is final.
module hdq_snap_window
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES              = NUM_LANES,
    parameter  int unsigned CAPTURES           = SNAP_CHANNELS,
    parameter  int unsigned SAMPLE_COUNT_WIDTH = 12,
    localparam int unsigned PairWidth          = SAMPLE_COUNT_WIDTH - 1,
    localparam int unsigned Channels           = LANES * NUM_SLOTS
) (
    input logic clk,
    input logic rst_n,

    input logic [SAMPLE_COUNT_WIDTH-1:0] count,

    // Sources
    input logic                                   pair_done,
    input logic [         PairWidth-1:0]          pair_index,
    input logic [          CAPTURES-1:0]          pair_invalid_low,
    input logic [          CAPTURES-1:0]          pair_invalid_high,
    input logic [          CAPTURES-1:0][CHANNEL_WIDTH-1:0] capture_channel,
    input logic [          Channels-1:0]          settings_take,
    input logic [             LANES-1:0]          test_pattern,
    input logic                                   realign,
    input logic                                   time_loaded,

    // Record, steady while window_open
    input logic                          window_open,
    input logic [         PairWidth-1:0] record_first,
    input logic [         PairWidth-1:0] record_last,
    input logic [SAMPLE_COUNT_WIDTH-1:0] record_decision,

    // The status words are taken when the readout starts and held until the next start
    input  logic                                   readout_start,
    output logic                                   ready_time,
    output logic [CAPTURES-1:0][STREAM_WIDTH-1:0]  status
);

  localparam int unsigned Width = SAMPLE_COUNT_WIDTH;
  // The record is offered five periods after the end of its window, M(e) + 20
  localparam int unsigned ReadyPeriods = 5;
  localparam int unsigned StatusInvalid = 2;
  localparam int unsigned StatusTestPattern = 3;
  localparam int unsigned StatusRealign = 4;
  localparam int unsigned StatusSettings = 5;
  localparam int unsigned StatusTimeSet = 6;

  function automatic logic negative(input logic [Width-1:0] difference);
    return difference[Width-1];
  endfunction

  // Bounds of the window, which ends at e = max(l, D)
  logic             bounds_valid;
  logic             bounds_early;
  logic [Width-1:0] first_sample;
  logic [Width-1:0] last_sample;
  logic [Width-1:0] window_end;
  logic [Width-1:0] settings_low;
  logic [Width-1:0] realign_high;
  logic [Width-1:0] ready_after;
  logic [Width-1:0] period_now;
  logic [Width-1:0] age_ahead;
  logic [Width-1:0] ready_wait;

  assign first_sample = {record_first, 1'b0};
  assign last_sample  = {record_last, 1'b1};
  assign period_now   = count + 1'b1;
  assign age_ahead    = count + Width'(4);
  assign ready_wait   = count - ready_after;
  assign ready_time   = bounds_valid && !negative(ready_wait);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bounds_valid <= 1'b0;
      bounds_early <= 1'b0;
      window_end   <= '0;
      settings_low <= '0;
      realign_high <= '0;
      ready_after  <= '0;
    end else begin
      // The window end comes a cycle after the last sample, and what is worked out from it
      // a cycle later
      bounds_early <= window_open;
      bounds_valid <= bounds_early && window_open;
      window_end   <= negative(last_sample - record_decision) ? record_decision : last_sample;
      settings_low <= first_sample - Width'(5);
      realign_high <= window_end + Width'(4);
      // The port period is count + 1, so count reaches e + 4 in period e + 5
      ready_after  <= window_end + Width'(ReadyPeriods - 1);
    end
  end

  logic [CAPTURES-1:0] flag_invalid;
  logic [CAPTURES-1:0] flag_pattern;
  logic [CAPTURES-1:0] flag_settings;
  logic                flag_realign;
  logic                flag_time;

  for (genvar capture = 0; capture < CAPTURES; capture++) begin : g_flags
    logic [LANE_WIDTH-1:0] lane;
    logic [SLOT_WIDTH-1:0] slot;

    assign lane = capture_channel[capture][CHANNEL_WIDTH-1-:LANE_WIDTH];
    assign slot = capture_channel[capture][SLOT_WIDTH-1:0];

    hdq_snap_flag #(
        .WIDTH(Width)
    ) u_invalid (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (age_ahead),
        .mark         (pair_done && (pair_invalid_low[capture] || pair_invalid_high[capture])),
        .position     ({pair_index, !pair_invalid_low[capture]}),
        .position_last({pair_index, pair_invalid_high[capture]}),
        .low          (first_sample),
        .high         (window_end),
        .hit          (flag_invalid[capture])
    );

    hdq_snap_flag #(
        .WIDTH(Width)
    ) u_pattern (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (age_ahead),
        .mark         (test_pattern[lane]),
        .position     (period_now),
        .position_last(period_now),
        .low          (first_sample),
        .high         (window_end),
        .hit          (flag_pattern[capture])
    );

    // A take at sample m of slot s pulses in cycle M(m) + s + 18
    logic [Width-1:0] take_sample;

    assign take_sample = count - Width'(3) - Width'(slot[SLOT_WIDTH-1]);

    hdq_snap_flag #(
        .WIDTH(Width)
    ) u_settings (
        .clk          (clk),
        .rst_n        (rst_n),
        .now          (age_ahead),
        .mark         (settings_take[capture_channel[capture]]),
        .position     (take_sample),
        .position_last(take_sample),
        .low          (settings_low),
        .high         (window_end - 1'b1),
        .hit          (flag_settings[capture])
    );
  end

  hdq_snap_flag #(
      .WIDTH(Width)
  ) u_realign (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (age_ahead),
      .mark         (realign),
      .position     (period_now),
      .position_last(period_now),
      .low          (settings_low),
      .high         (realign_high),
      .hit          (flag_realign)
  );

  hdq_snap_flag #(
      .WIDTH(Width)
  ) u_time (
      .clk          (clk),
      .rst_n        (rst_n),
      .now          (age_ahead),
      .mark         (time_loaded),
      .position     (period_now),
      .position_last(period_now),
      .low          (first_sample + 1'b1),
      .high         (window_end),
      .hit          (flag_time)
  );

  // Status words, latched at the readout start, when every flag of the window is final. A
  // packet can wait on the sink for longer than a run is kept.
  logic [CAPTURES-1:0][STREAM_WIDTH-1:0] status_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else if (readout_start) begin
      for (int capture = 0; capture < CAPTURES; capture++) begin
        status_q[capture]                    <= '0;
        status_q[capture][StatusInvalid]     <= flag_invalid[capture];
        status_q[capture][StatusTestPattern] <= flag_pattern[capture];
        status_q[capture][StatusRealign]     <= flag_realign;
        status_q[capture][StatusSettings]    <= flag_settings[capture];
        status_q[capture][StatusTimeSet]     <= flag_time;
      end
    end
  end

  assign status = status_q;

`ifndef SYNTHESIS
  // Assertions
  a_window_ordered :
  assert property (@(posedge clk) disable iff (!rst_n)
      bounds_valid |-> !negative(window_end - first_sample))
  else $error("hdq_snap_window: window ends at %0d before its first sample %0d", window_end,
               first_sample);

  a_ready_after_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      ready_time |-> !negative(count - window_end - Width'(ReadyPeriods - 1)))
  else $error("hdq_snap_window: record ready before period e + %0d", ReadyPeriods);
`endif

endmodule
