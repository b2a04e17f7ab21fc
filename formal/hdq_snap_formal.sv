// Proof harness of the snapshot unit on a small ring: from the start of its readout until its
// last packet has ended, no word of a frozen record is written, and the ring is read only then

// The proofs check each property on the state of the same cycle. Simulation runs them as
// concurrent assertions.
`ifdef FORMAL
`define HDQ_CHECK(name, expression) \
  always_comb if (rst_n) name : assert (expression);
`else
`define HDQ_CHECK(name, expression) \
  name : assert property (@(posedge clk) disable iff (!rst_n) expression);
`endif

module hdq_snap_formal
  import hdq_pkg::*;
#(
    parameter int unsigned REGION_SAMPLES = 32
) (
    input logic clk,
    input logic rst_n,

    // Settings as a COMMIT leaves them, and the commands
    input hdq_snap_cfg_t cfg_in,
    input logic          arm_in,
    input logic          force_in,
    input logic          abort_in,

    // Start of a COMMIT that changes the prescale
    input hdq_snap_prescale_t prescale_in,

    // Lanes and the burst trigger
    input logic           [NUM_LANES-1:0]                        tap_valid_in,
    input logic           [NUM_LANES-1:0][SNAP_SAMPLE_WIDTH-1:0] tap_value_in,
    input hdq_snap_open_t [NUM_LANES-1:0]                        open_in,
    input logic                                                  burst_in,

    // Scheduler: takes a word when it may, and the port accepts one
    input logic take_in,
    input logic ready_in
);

  localparam int unsigned Captures = SNAP_CHANNELS;
  localparam int unsigned RegionWords = REGION_SAMPLES / 2;
  localparam int unsigned RegionWidth = $clog2(RegionWords);
  localparam int unsigned CaptureWidth = $clog2(Captures);

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Time base: a sample period every four cycles, from a few cycles after reset
  logic [           2:0] startup;
  logic [SLOT_WIDTH-1:0] phase;
  logic [TIME_WIDTH-1:0] sample_count;
  hdq_time_t             time_code;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      startup      <= '0;
      phase        <= '0;
      sample_count <= '0;
    end else begin
      if (startup != 3'd7) begin
        startup <= startup + 1'b1;
      end else begin
        phase <= phase + 1'b1;
      end
      if (time_code.sample_start) begin
        sample_count <= sample_count + 1'b1;
      end
    end
  end

  always_comb begin
    time_code.locked       = startup == 3'd7;
    time_code.phase        = phase;
    time_code.sample_start = startup == 3'd7 && phase == '0;
    time_code.sample_count = sample_count;
  end

  // Inputs the unit sees
  hdq_snap_cmd_t                                   snap_cmd;
  hdq_snap_tap_t      [NUM_LANES-1:0]              tap;
  hdq_burst_trigger_t                              burst_trigger;
  snap_tap_e                                       tap_select;
  hdq_wave_word_t                                  wave_word;
  logic                                            wave_ready;
  logic                                            wave_sent;
  hdq_snap_status_t                                snap_status;

  assign snap_cmd = '{arm: arm_in, force_record: force_in, abort_record: abort_in};

  always_comb begin
    burst_trigger       = '0;
    burst_trigger.valid = burst_in;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      tap[lane].valid = tap_valid_in[lane];
      tap[lane].slot  = phase;
      tap[lane].tap   = tap_select;
      tap[lane].value = tap_value_in[lane];
    end
  end

  hdq_snap #(
      .REGION_SAMPLES(REGION_SAMPLES)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .snap_cfg     (cfg_in),
      .snap_cmd     (snap_cmd),
      .snap_prescale(prescale_in),
      .time_code    (time_code),
      .tap          (tap),
      .open         (open_in),
      .tap_select   (tap_select),
      .settings_take('0),
      .test_pattern ('0),
      .realign      (1'b0),
      .burst_trigger(burst_trigger),
      .wave_word    (wave_word),
      .wave_ready   (wave_ready),
      .wave_sent    (wave_sent),
      .snap_status  (snap_status)
  );

  // Settings obey the COMMIT rules, scaled to the small ring, and opens lag by a few samples
  // so that a record fits the ring at its decision
  always_comb begin
    if (rst_n) begin
      assume (cfg_in.length[0] == 1'b0 && cfg_in.length >= SNAP_LENGTH_WIDTH'(2) &&
              32'(cfg_in.length) <= REGION_SAMPLES);
      assume (32'(cfg_in.pre) <= REGION_SAMPLES / 4 && cfg_in.pre <= SNAP_PRE_WIDTH'(cfg_in.length));
      assume (cfg_in.mode != SNAP_RESERVED);
      assume (cfg_in.mode == SNAP_OFF || cfg_in.capture[0].enable || cfg_in.capture[1].enable ||
              cfg_in.capture[2].enable || cfg_in.capture[3].enable);
      assume (cfg_in.prescale != '0);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        assume (!open_in[lane].valid || open_in[lane].lag <= QUAL_WIDTH'(2));
      end
    end
  end

  // Scheduler and port: a packet once started takes a word whenever the port can load one
  logic out_valid;
  logic out_last;
  logic in_packet;

  assign wave_ready = wave_word.valid && (!out_valid || ready_in) && (in_packet || take_in);
  assign wave_sent  = out_valid && ready_in && out_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_last  <= 1'b0;
      in_packet <= 1'b0;
    end else begin
      if (wave_ready) begin
        out_valid <= 1'b1;
        out_last  <= wave_word.last;
        in_packet <= !wave_word.last;
      end else if (ready_in) begin
        out_valid <= 1'b0;
      end
    end
  end

  // The record under protection: from its readout start to the end of its last packet, or of
  // the packet on the stream when an ARM or ABORT comes, or at once if none is on it
  logic                          protect;
  logic                          wait_packet;
  logic [        Captures-1:0]   protect_enable;
  logic [     RegionWidth-1:0]   protect_first;
  logic [WAVE_WORDS_WIDTH-1:0]   protect_words;
  logic [  CaptureWidth+1-1:0]   packets_left;
  logic                          on_stream;
  logic                          command;

  assign on_stream = out_valid || in_packet;
  assign command = arm_in || abort_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      protect        <= 1'b0;
      wait_packet    <= 1'b0;
      protect_enable <= '0;
      protect_first  <= '0;
      protect_words  <= '0;
      packets_left   <= '0;
    end else if (u_dut.readout_start) begin
      protect        <= 1'b1;
      wait_packet    <= 1'b0;
      protect_enable <= u_dut.capture_enable;
      protect_first  <= u_dut.first_word;
      protect_words  <= u_dut.sample_words;
      packets_left   <= ($bits(packets_left))'($countones(u_dut.capture_enable));
    end else if (protect) begin
      if (wave_sent) begin
        packets_left <= packets_left - 1'b1;
      end
      if (wave_sent && (packets_left == ($bits(packets_left))'(1) || wait_packet)) begin
        protect     <= 1'b0;
        wait_packet <= 1'b0;
      end else if (command && !wait_packet) begin
        // A packet whose last word is accepted in this cycle has ended
        if (on_stream && !wave_sent) begin
          wait_packet <= 1'b1;
        end else begin
          protect <= 1'b0;
        end
      end
    end
  end

  // A write address inside the record
  logic [   CaptureWidth-1:0] write_capture;
  logic [    RegionWidth-1:0] write_offset;
  logic                       write_in_record;

  assign write_capture = u_dut.write_addr[RegionWidth+:CaptureWidth];
  assign write_offset = u_dut.write_addr[RegionWidth-1:0] - protect_first;
  assign write_in_record = protect_enable[write_capture] &&
      32'(write_offset) < 32'(protect_words);

  `HDQ_CHECK(a_no_record_write, !(protect && u_dut.write_enable && write_in_record))
  `HDQ_CHECK(a_no_write_in_readout, !(protect && u_dut.write_enable))
  `HDQ_CHECK(a_read_in_readout, !u_dut.read_enable || protect)
  `HDQ_CHECK(a_packet_no_gap, !(in_packet && (!out_valid || ready_in) && !wave_word.valid))

  // Reach: a record of two packets under protection, and an ARM or ABORT that waits for the
  // packet on the stream
  c_protected :
  cover property (@(posedge clk) disable iff (!rst_n) protect && packets_left == 3'd2);
  c_cut_waits :
  cover property (@(posedge clk) disable iff (!rst_n) protect && wait_packet);

endmodule
