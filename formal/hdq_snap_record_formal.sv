// Record control held in reset for its first cycle only, so a proof covers only the states
// reachable from reset
module hdq_snap_record_formal
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES              = NUM_LANES,
    parameter  int unsigned CAPTURES           = SNAP_CHANNELS,
    parameter  int unsigned REGION_WORDS       = SNAP_REGION_WORDS,
    parameter  int unsigned SAMPLE_COUNT_WIDTH = 12,
    localparam int unsigned RegionWidth        = $clog2(REGION_WORDS),
    localparam int unsigned PairWidth          = SAMPLE_COUNT_WIDTH - 1,
    localparam int unsigned Channels           = LANES * NUM_SLOTS
) (
    input logic clk,

    input hdq_snap_cfg_t      snap_cfg,
    input hdq_burst_trigger_t burst_trigger,
    input hdq_time_t          time_code,
    input hdq_snap_cmd_t      snap_cmd,
    input hdq_snap_prescale_t snap_prescale,

    input hdq_snap_open_t [LANES-1:0] open,

    input logic [Channels-1:0] settings_take,
    input logic [   LANES-1:0] test_pattern,
    input logic                realign,

    input  logic                                              tap_start,
    input  logic [SAMPLE_COUNT_WIDTH-1:0]                     count,
    input  logic                                              pair_done,
    input  logic [         PairWidth-1:0]                     pair_index,
    input  logic [          CAPTURES-1:0]                     pair_invalid_low,
    input  logic [          CAPTURES-1:0]                     pair_invalid_high,
    output logic                                              pair_write,
    input  logic                                              write_busy,
    output snap_tap_e                                         tap,
    output logic [          CAPTURES-1:0]                     capture_enable,
    output logic [          CAPTURES-1:0][CHANNEL_WIDTH-1:0]  capture_channel,

    output logic                                                       readout_start,
    output logic [RegionWidth-1:0]                                     first_word,
    output logic [WAVE_WORDS_WIDTH-1:0]                                sample_words,
    output logic [CAPTURES-1:0][WAVE_HEAD_WORDS-1:0][STREAM_WIDTH-1:0] head,
    output logic [CAPTURES-1:0][STREAM_WIDTH-1:0]                      status,
    output logic                                                       cut,
    input  logic                                                       on_stream,
    input  logic                                                       readout_busy,
    input  logic                                                       readout_done,

    output hdq_snap_status_t snap_status
);

  // Reset from the initial value. The reset input of the unit is left out, so the proof
  // starts from the reset state and never leaves the states reachable from it.
  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  hdq_snap_record #(
      .LANES             (LANES),
      .CAPTURES          (CAPTURES),
      .REGION_WORDS      (REGION_WORDS),
      .SAMPLE_COUNT_WIDTH(SAMPLE_COUNT_WIDTH)
  ) u_record (
      .rst_n(started),
      .*
  );

endmodule
