// Capture select, pair packing and ring writes of the snapshot unit.
// Each capture channel takes its channel's tap value in that channel's slot cycle, and once a
// sample period is complete we hold the even sample and pack it with the odd one that follows.
// The four words of a pair are SECDED-encoded and written one a cycle, in capture-channel order,
// when the record control allows that pair. Samples are numbered by the sample period in which
// they entered the lanes, counted here from the first sample_start, so a TIME_SET moves nothing.
module hdq_snap_capture
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES        = NUM_LANES,
    parameter  int unsigned CAPTURES     = 4,
    parameter  int unsigned REGION_WORDS = 512,
    parameter  int unsigned SAMPLE_COUNT_WIDTH  = 12,
    localparam int unsigned CaptureWidth = $clog2(CAPTURES),
    localparam int unsigned RegionWidth  = $clog2(REGION_WORDS),
    localparam int unsigned AddrWidth    = CaptureWidth + RegionWidth,
    localparam int unsigned PairWidth    = SAMPLE_COUNT_WIDTH - 1
) (
    input logic clk,
    input logic rst_n,

    // Tap buses, slot 0 of a sample period in the cycle of tap_start, and the tap that slot 0
    // was taken from
    input logic                                  tap_start,
    input snap_tap_e                             tap_kind,
    input logic [LANES-1:0]                      tap_valid,
    input logic [LANES-1:0][   SAMPLE_WIDTH-1:0] tap_value,

    // Settings taken at arming
    input logic [CAPTURES-1:0]                   enable,
    input logic [CAPTURES-1:0][CHANNEL_WIDTH-1:0] channel,

    // Sample periods so far, and pairs as they complete
    output logic [SAMPLE_COUNT_WIDTH-1:0] count,
    output logic                   pair_done,
    output logic [  PairWidth-1:0] pair_index,
    output logic [   CAPTURES-1:0] pair_invalid_low,
    output logic [   CAPTURES-1:0] pair_invalid_high,
    input  logic                   pair_write,

    // Ring port
    output logic                       write_enable,
    output logic [      AddrWidth-1:0] write_addr,
    output logic [SNAP_CODE_WIDTH-1:0] write_data,
    output logic                       write_busy
);

  localparam int unsigned LagWidth = $clog2(SNAP_TAP_LATE_PERIODS + 1);
  localparam int unsigned StepWidth = CaptureWidth + 1;

  // Phase within the sample period on the tap buses
  logic [SLOT_WIDTH-1:0] phase;
  logic [SLOT_WIDTH-1:0] phase_now;

  assign phase_now = tap_start ? '0 : phase;

  // The first sample_start after reset starts period 0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase <= '0;
      count <= '1;
    end else begin
      phase <= phase_now + 1'b1;
      if (tap_start) begin
        count <= count + 1'b1;
      end
    end
  end

  // Capture select
  logic [CAPTURES-1:0][SAMPLE_WIDTH-1:0] captured;
  logic [CAPTURES-1:0]                   captured_valid;

  for (genvar capture = 0; capture < CAPTURES; capture++) begin : g_capture
    logic [LANE_WIDTH-1:0] lane;
    logic [SLOT_WIDTH-1:0] slot;

    assign lane = channel[capture][CHANNEL_WIDTH-1-:LANE_WIDTH];
    assign slot = channel[capture][SLOT_WIDTH-1:0];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        captured[capture]       <= '0;
        captured_valid[capture] <= 1'b0;
      end else if (phase_now == slot) begin
        captured[capture]       <= tap_value[lane];
        captured_valid[capture] <= tap_valid[lane];
      end
    end
  end

  // Pair packing, in the tap_start cycle that follows a complete sample period on the bus. That
  // sample entered the lanes a latency before the period that just ended, one or three periods
  // as its slot-0 entry's tap says. The earlier sample of a pair sits in the low half.
  logic [           LagWidth-1:0]         period_lag;
  logic [SAMPLE_COUNT_WIDTH-1:0]         completed;
  logic [CAPTURES-1:0][SAMPLE_WIDTH-1:0] low;
  logic [CAPTURES-1:0]                   low_valid;
  logic [CAPTURES-1:0][STREAM_WIDTH-1:0] pair_data;
  logic                                  odd_done;

  assign completed = count - SAMPLE_COUNT_WIDTH'(period_lag);
  assign odd_done = tap_start && completed[0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low          <= '0;
      low_valid    <= '0;
      pair_data    <= '0;
      pair_done    <= 1'b0;
      pair_index   <= '0;
      pair_invalid_low  <= '0;
      pair_invalid_high <= '0;
      period_lag   <= LagWidth'(SNAP_TAP_EARLY_PERIODS);
    end else begin
      pair_done <= odd_done;
      if (tap_start) begin
        period_lag <= (tap_kind inside {TAP_RAW, TAP_BASELINE_SUB}) ?
            LagWidth'(SNAP_TAP_EARLY_PERIODS) : LagWidth'(SNAP_TAP_LATE_PERIODS);
      end
      if (tap_start && !completed[0]) begin
        low       <= captured;
        low_valid <= captured_valid;
      end
      if (odd_done) begin
        for (int capture = 0; capture < CAPTURES; capture++) begin
          pair_data[capture] <= {captured[capture], low[capture]};
        end
        pair_index   <= completed[SAMPLE_COUNT_WIDTH-1:1];
        pair_invalid_low  <= ~low_valid;
        pair_invalid_high <= ~captured_valid;
      end
    end
  end

  // Encode and write, one capture channel a cycle
  logic                          writing;
  logic [         StepWidth-1:0] step;
  logic [      CaptureWidth-1:0] step_capture;
  logic [  SNAP_PAIR_WIDTH-1:0] step_data;
  logic [   SNAP_CODE_WIDTH-1:0] step_code;
  logic [       RegionWidth-1:0] region_word;

  assign step_capture = step[CaptureWidth-1:0];
  assign step_data = pair_data[step_capture];
  assign region_word = pair_index[RegionWidth-1:0];

  hdq_secded_enc #(
      .DATA_WIDTH(SNAP_PAIR_WIDTH)
  ) u_enc (
      .data(step_data),
      .code(step_code)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writing      <= 1'b0;
      step         <= '0;
      write_enable <= 1'b0;
      write_addr   <= '0;
      write_data   <= '0;
    end else begin
      if (pair_done) begin
        writing <= pair_write;
        step    <= '0;
      end else if (writing) begin
        step <= step + 1'b1;
        if (32'(step) == CAPTURES - 1) begin
          writing <= 1'b0;
        end
      end
      write_enable <= writing && enable[step_capture];
      write_addr   <= {step_capture, region_word};
      write_data   <= step_code;
    end
  end

  assign write_busy = pair_done || writing || write_enable;

`ifndef SYNTHESIS
  // Assertions
  a_pair_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) pair_done |-> !writing)
  else $error("hdq_snap_capture: a pair completes while the previous one is written");

  a_write_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(write_enable))
  else $error("hdq_snap_capture: unknown ring write");
`endif

  if (CAPTURES < 2 || (1 << CaptureWidth) != CAPTURES) begin : g_captures_check
    $error("hdq_snap_capture: %0d capture channels, a power of two from 2 is needed", CAPTURES);
  end

endmodule
