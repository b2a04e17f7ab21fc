// Waveform snapshots: records of up to four channels at one lane tap, sent as waveform packets.
// The capture side packs each capture channel's samples in pairs into its region of the ring,
// the record control picks a candidate and freezes the ring once the record is in it, and the
// readout sends the frozen record through the spectra's read and decode stage. The ring has
// one port, so writes and readout never overlap: the ring is frozen for the whole readout.
module hdq_snap
  import hdq_pkg::*;
#(
    parameter int unsigned LANES          = NUM_LANES,
    parameter int unsigned REGION_SAMPLES = SNAP_REGION_SAMPLES
) (
    input logic clk,
    input logic rst_n,

    input hdq_snap_cfg_t      snap_cfg,
    input hdq_snap_cmd_t      snap_cmd,
    input hdq_snap_prescale_t snap_prescale,
    input hdq_time_t          time_code,

    // Lanes
    input  hdq_snap_tap_t  [LANES-1:0] tap,
    input  hdq_snap_open_t [LANES-1:0] open,
    output snap_tap_e                  tap_select,

    // Record flag sources and the burst trigger
    input logic [LANES*NUM_SLOTS-1:0] settings_take,
    input logic [          LANES-1:0] test_pattern,
    input logic                       realign,
    input hdq_burst_trigger_t         burst_trigger,

    // Scheduler
    output hdq_wave_word_t wave_word,
    input  logic           wave_ready,
    input  logic           wave_sent,

    output hdq_snap_status_t snap_status
);

  localparam int unsigned Captures = SNAP_CHANNELS;
  localparam int unsigned RegionWords = REGION_SAMPLES / 2;
  localparam int unsigned RingWords = Captures * RegionWords;
  localparam int unsigned RingAddrWidth = $clog2(RingWords);
  localparam int unsigned RegionWidth = $clog2(RegionWords);
  localparam int unsigned SampleCountWidth = RegionWidth + 3;
  localparam int unsigned PairWidth = SampleCountWidth - 1;
  localparam int unsigned PacketWidth = $clog2(WAVE_HEAD_WORDS + RegionWords + 2);
  localparam int unsigned StatusCorrected = 0;
  localparam int unsigned StatusUncorrectable = 1;

  // Tap buses, as registered at the lanes' edge
  logic [LANES-1:0]                        tap_valid;
  logic [LANES-1:0][SNAP_SAMPLE_WIDTH-1:0] tap_value;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      tap_valid[lane] = tap[lane].valid;
      tap_value[lane] = tap[lane].value;
    end
  end

  // Capture and ring writes
  logic [Captures-1:0]                      capture_enable;
  logic [Captures-1:0][CHANNEL_WIDTH-1:0]   capture_channel;
  logic [SampleCountWidth-1:0]              count;
  logic                                     pair_done;
  logic [PairWidth-1:0]                     pair_index;
  logic [Captures-1:0]                      pair_invalid_low;
  logic [Captures-1:0]                      pair_invalid_high;
  logic                                     pair_write;
  logic                                     write_enable;
  logic [RingAddrWidth-1:0]                 write_addr;
  logic [SNAP_CODE_WIDTH-1:0]               write_data;
  logic                                     write_busy;

  hdq_snap_capture #(
      .LANES             (LANES),
      .CAPTURES          (Captures),
      .REGION_WORDS      (RegionWords),
      .SAMPLE_COUNT_WIDTH(SampleCountWidth)
  ) u_capture (
      .clk         (clk),
      .rst_n       (rst_n),
      .tap_start   (time_code.sample_start),
      .tap_kind    (tap[0].tap),
      .tap_valid   (tap_valid),
      .tap_value   (tap_value),
      .enable      (capture_enable),
      .channel     (capture_channel),
      .count       (count),
      .pair_done   (pair_done),
      .pair_index  (pair_index),
      .pair_invalid_low (pair_invalid_low),
      .pair_invalid_high(pair_invalid_high),
      .pair_write  (pair_write),
      .write_enable(write_enable),
      .write_addr  (write_addr),
      .write_data  (write_data),
      .write_busy  (write_busy)
  );

  // Record control
  logic                                                        readout_start;
  logic [RegionWidth-1:0]                                      first_word;
  logic [WAVE_WORDS_WIDTH-1:0]                                 sample_words;
  logic [Captures-1:0][WAVE_HEAD_WORDS-1:0][STREAM_WIDTH-1:0]  head;
  logic [Captures-1:0][STREAM_WIDTH-1:0]                       status;
  logic                                                        cut;
  logic                                                        on_stream;
  logic                                                        readout_busy;
  logic                                                        readout_done;
  hdq_snap_status_t                                            record_status;

  hdq_snap_record #(
      .LANES             (LANES),
      .CAPTURES          (Captures),
      .REGION_WORDS      (RegionWords),
      .SAMPLE_COUNT_WIDTH(SampleCountWidth)
  ) u_record (
      .clk            (clk),
      .rst_n          (rst_n),
      .snap_cfg       (snap_cfg),
      .snap_cmd       (snap_cmd),
      .snap_prescale  (snap_prescale),
      .burst_trigger  (burst_trigger),
      .time_code      (time_code),
      .open           (open),
      .settings_take  (settings_take),
      .test_pattern   (test_pattern),
      .realign        (realign),
      .tap_start      (time_code.sample_start),
      .count          (count),
      .pair_done      (pair_done),
      .pair_index     (pair_index),
      .pair_invalid_low (pair_invalid_low),
      .pair_invalid_high(pair_invalid_high),
      .pair_write     (pair_write),
      .write_busy     (write_busy),
      .tap            (tap_select),
      .capture_enable (capture_enable),
      .capture_channel(capture_channel),
      .readout_start  (readout_start),
      .first_word     (first_word),
      .sample_words   (sample_words),
      .head           (head),
      .status         (status),
      .cut            (cut),
      .on_stream      (on_stream),
      .readout_busy   (readout_busy),
      .readout_done   (readout_done),
      .snap_status    (record_status)
  );

  // Readout
  logic                       read_enable;
  logic [RingAddrWidth-1:0]   read_addr;
  logic [SNAP_CODE_WIDTH-1:0] ring_rdata;
  hdq_word_t                  readout_word;
  logic [PacketWidth-1:0]      readout_words;
  logic                       error_single;
  logic                       error_double;

  hdq_snap_readout #(
      .CAPTURES     (Captures),
      .REGION_WORDS (RegionWords),
      .HEAD_WORDS   (WAVE_HEAD_WORDS),
      .CORRECTED_BIT(StatusCorrected),
      .DOUBLE_BIT   (StatusUncorrectable)
  ) u_readout (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (readout_start),
      .enable      (capture_enable),
      .first_word  (first_word),
      .sample_words(PacketWidth'(sample_words)),
      .head        (head),
      .status      (status),
      .cut         (cut),
      .read_enable (read_enable),
      .read_addr   (read_addr),
      .rdata       (ring_rdata),
      .wave_word   (readout_word),
      .wave_words  (readout_words),
      .wave_ready  (wave_ready),
      .wave_sent   (wave_sent),
      .on_stream   (on_stream),
      .busy        (readout_busy),
      .done        (readout_done),
      .error_single(error_single),
      .error_double(error_double)
  );

  assign wave_word = '{
          valid: readout_word.valid,
          last: readout_word.last,
          words: WAVE_WORDS_WIDTH'(readout_words),
          data: readout_word.data
      };

  // Ring, one port shared by the writes and the readout, which never overlap
  logic                       ring_ce;
  logic [RingAddrWidth-1:0]   ring_addr;

  assign ring_ce   = write_enable || read_enable;
  assign ring_addr = write_enable ? write_addr : read_addr;

  hdq_ram_sp #(
      .DEPTH(RingWords),
      .WIDTH(SNAP_CODE_WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ring_ce),
      .we   (write_enable),
      .addr (ring_addr),
      .wdata(write_data),
      .rdata(ring_rdata)
  );

  // Status into control
  always_comb begin
    snap_status               = record_status;
    snap_status.corrected     = error_single;
    snap_status.uncorrectable = error_double;
  end

`ifndef SYNTHESIS
  // Assertions
  a_ring_port :
  assert property (@(posedge clk) disable iff (!rst_n) !(write_enable && read_enable))
  else $error("hdq_snap: ring write and read in one cycle");

  a_frozen_while_read :
  assert property (@(posedge clk) disable iff (!rst_n) readout_busy |-> !write_enable)
  else $error("hdq_snap: ring written while its record is read out");

`endif

endmodule
