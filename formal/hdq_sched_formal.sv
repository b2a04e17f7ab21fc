// Proof harness of the round-robin poll and the waveform credit counter, whose own assertions
// carry the service bound and the whole-packet rule
module hdq_sched_formal
  import hdq_pkg::*;
#(
    parameter int unsigned CHANNELS = 16,
    localparam int unsigned ChannelWidth = $clog2(CHANNELS),
    localparam int unsigned BudgetWidth = BUDGET_WIDTH
) (
    input logic                clk,
    input logic                rst_n,
    input logic [CHANNELS-1:0] request,
    input logic                grant,

    // Waveform source: settings at a packet boundary, the waiting packet's length and
    // whether it may start
    input logic                   settings_take,
    input logic [BudgetWidth-1:0] wave_budget,
    input logic [BudgetWidth-1:0] wave_burst,
    input logic [BudgetWidth-1:0] wave_words,
    input logic                   wave_waiting
);

  logic                    pick_valid;
  logic [ChannelWidth-1:0] pick;
  logic                    wave_pay;
  logic                    wave_take;
  logic [ BudgetWidth-1:0] wave_credits;
  logic [ BudgetWidth-1:0] wave_cap;
  logic                    wave_gain;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end

  // Legal budgets and packet lengths, as control and the snapshot unit give them
  always_comb begin
    assume (wave_budget <= BudgetWidth'(CYCLES_PER_WINDOW));
    assume (wave_words >= BudgetWidth'(WAVE_HEAD_WORDS + 2));
    assume (wave_words <= BudgetWidth'(WAVE_PACKET_WORDS_MAX));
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

  // The waveform packet starts in the first cycle its counter can pay it
  assign wave_take = wave_waiting && wave_pay;

  hdq_sched_credit #(
      .WIDTH       (BudgetWidth),
      .MAX_WORDS   (WAVE_PACKET_WORDS_MAX),
      .BUDGET_RESET(SYS_CFG_RESET.snap.budget),
      .BURST_RESET (SYS_CFG_RESET.snap.burst),
      .WINDOW      (CYCLES_PER_WINDOW)
  ) u_wave_credit (
      .clk           (clk),
      .rst_n         (rst_n),
      .settings_take (settings_take),
      .budget_setting(wave_budget),
      .burst_setting (wave_burst),
      .need          (wave_words),
      .take          (wave_take),
      .pay           (wave_pay),
      .credits       (wave_credits),
      .cap           (wave_cap),
      .gain          (wave_gain)
  );

  // Longest wait of each channel: every other channel served once before it
  logic [CHANNELS-1:0] longest_wait;

  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_wait
    assign longest_wait[channel] = 32'(u_dut.g_service[channel].passed_over) == CHANNELS - 1 &&
        grant && pick_valid && 32'(pick) == channel;

    c_longest_wait :
    cover property (@(posedge clk) disable iff (!rst_n) longest_wait[channel]);
  end

  // Waveform packets of the longest length, paid on the credit of the same cycle, and
  // started from a cap lowered below the count
  logic wave_longest;
  logic wave_on_gain;
  logic wave_over_cap;

  assign wave_longest = wave_take && wave_words == BudgetWidth'(WAVE_PACKET_WORDS_MAX);
  assign wave_on_gain = wave_take && wave_gain && wave_credits == wave_words - 1'b1;
  assign wave_over_cap = wave_take && wave_credits > wave_cap;

  c_wave_on_gain :
  cover property (@(posedge clk) disable iff (!rst_n) wave_on_gain);

  // A packet of 517 words needs as many credits first, far deeper than the cover depth, so
  // these two are covered by the random run alone
`ifndef FORMAL
  c_wave_longest :
  cover property (@(posedge clk) disable iff (!rst_n) wave_longest);
  c_wave_over_cap :
  cover property (@(posedge clk) disable iff (!rst_n) wave_over_cap);
`endif

endmodule
