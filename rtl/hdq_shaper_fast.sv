// Fast filters of one lane: floor of the mean of the last 2^S samples on the
// trigger input, and the sum G of the last 2^S baseline-subtracted samples
module hdq_shaper_fast
  import hdq_pkg::*;
#(
    parameter int unsigned SHIFT_WIDTH = 2
) (
    input logic clk,
    input logic rst_n,

    // Sample of one channel, with its settings
    input logic [  SLOT_WIDTH-1:0] slot,
    input logic                    restart,
    input logic [ SHIFT_WIDTH-1:0] shift,
    input logic [SAMPLE_WIDTH-1:0] trigger_input,
    input logic [SAMPLE_WIDTH-1:0] sub_input,

    // Filter outputs, two cycles later
    output logic [  SAMPLE_WIDTH-1:0] fast,
    output logic [FAST_SUM_WIDTH-1:0] fast_sum
);

  localparam int unsigned NumFilters = 2;
  localparam int unsigned MaxShift = 2 ** SHIFT_WIDTH - 1;
  localparam int unsigned WindowLength = 2 ** MaxShift;
  localparam int unsigned PairWidth = SAMPLE_WIDTH + 1;
  localparam int unsigned PairCount = WindowLength / 2 - 1;
  localparam int unsigned SumWidth = SAMPLE_WIDTH + MaxShift;

  localparam int unsigned TriggerFilter = 0;
  localparam int unsigned TimingFilter = 1;

  logic [SAMPLE_WIDTH-1:0] filter_input[NumFilters];

  assign filter_input[TriggerFilter] = trigger_input;
  assign filter_input[TimingFilter]  = sub_input;

  logic [SHIFT_WIDTH-1:0] shift_s2;

  always_ff @(posedge clk) begin
    shift_s2 <= shift;
  end

  for (genvar f = 0; f < NumFilters; f++) begin : g_filter

    // Per-channel history as the newest sample and the sums of its adjacent pairs in both
    // alignments (odd: 0+1, 2+3, 4+5; even: 1+2, 3+4, 5+6), so a new sample turns the odd pairs
    // into the even ones. We add the new sample to every channel's newest sample and pick
    // the sum by slot afterwards, which keeps the slot decode off the adder.
    logic signed [SAMPLE_WIDTH-1:0] newest  [NUM_SLOTS];
    logic signed [   PairWidth-1:0] odd     [NUM_SLOTS] [PairCount];
    logic signed [   PairWidth-1:0] even    [NUM_SLOTS] [PairCount];
    logic signed [   PairWidth-1:0] with_new[NUM_SLOTS];
    logic signed [   PairWidth-1:0] fresh;
    logic signed [SAMPLE_WIDTH-1:0] sample;

    assign sample = $signed(filter_input[f]);
    assign fresh  = PairWidth'(sample);

    always_comb begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        with_new[s] = fresh + PairWidth'(newest[s]);
      end
    end

    always_ff @(posedge clk) begin
      for (int s = 0; s < NUM_SLOTS; s++) begin
        if (slot == SLOT_WIDTH'(s)) begin
          newest[s] <= sample;
          odd[s][0] <= restart ? fresh : with_new[s];
          for (int i = 1; i < PairCount; i++) begin
            odd[s][i] <= restart ? '0 : even[s][i-1];
          end
          for (int i = 0; i < PairCount; i++) begin
            even[s][i] <= restart ? '0 : odd[s][i];
          end
        end
      end
    end

    // Stage 2: pair sums
    logic signed [SAMPLE_WIDTH-1:0] newest_s2;
    logic signed [   PairWidth-1:0] pair_s2  [WindowLength/2];

    always_ff @(posedge clk) begin
      newest_s2  <= sample;
      pair_s2[0] <= restart ? fresh : with_new[slot];
      for (int i = 0; i < PairCount; i++) begin
        pair_s2[i+1] <= restart ? '0 : even[slot][i];
      end
    end

    // Stage 3: wider sums, and the shift on the trigger input
    logic signed [SumWidth-1:0] quad_newer;
    logic signed [SumWidth-1:0] quad_older;
    logic signed [SumWidth-1:0] total;
    logic signed [SumWidth-1:0] selected;

    always_comb begin
      quad_newer = SumWidth'(pair_s2[0]) + SumWidth'(pair_s2[1]);
      quad_older = SumWidth'(pair_s2[2]) + SumWidth'(pair_s2[3]);
      total = quad_newer + quad_older;
      unique case (shift_s2)
        SHIFT_WIDTH'(0): selected = SumWidth'(newest_s2);
        SHIFT_WIDTH'(1): selected = SumWidth'(pair_s2[0]);
        SHIFT_WIDTH'(2): selected = quad_newer;
        default: selected = total;
      endcase
    end

    if (f == TriggerFilter) begin : g_mean
      logic signed [SumWidth-1:0] mean;

      assign mean = selected >>> shift_s2;

      always_ff @(posedge clk) begin
        fast <= mean[SAMPLE_WIDTH-1:0];
      end

      // The mean of 16-bit samples fits in 16 bits
      logic unused_mean;
      assign unused_mean = ^mean[SumWidth-1:SAMPLE_WIDTH];
    end else begin : g_sum
      always_ff @(posedge clk) begin
        fast_sum <= FAST_SUM_WIDTH'(selected);
      end
    end

  end

`ifndef SYNTHESIS
  if (SumWidth != FAST_SUM_WIDTH) begin : g_sum_width
    $error("hdq_shaper_fast: sum width %0d differs from FAST_SUM_WIDTH", SumWidth);
  end

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({slot, restart}))
  else $error("hdq_shaper_fast: unknown slot or restart");
`endif

endmodule
