// Spectrum packets of a closed bank, one per channel of its mask in channel order.
// We issue one word a cycle while the prefetch FIFO has room for everything in flight, so
// once the scheduler starts a packet the FIFO never runs dry, whatever spec_ready does.
// Bins are read from the lane's bank and corrected on the way. The status word goes
// through the same pipeline last, after every bin of its packet has been decoded.
module hdq_spectra_readout
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES         = NUM_LANES,
    parameter  int unsigned SLOTS         = NUM_SLOTS,
    parameter  int unsigned BINS          = SPEC_BINS,
    localparam int unsigned Channels      = LANES * SLOTS,
    localparam int unsigned ChannelWidth  = $clog2(Channels),
    localparam int unsigned BankAddrWidth = $clog2(SLOTS * BINS)
) (
    input logic clk,
    input logic rst_n,

    // Context of the closed integration, steady from start to done
    input logic                                              start,
    input logic                                              bank,
    input logic [           Channels-1:0]                    mask,
    input logic [         TIME_WIDTH-1:0]                    start_time,
    input logic [      COUNTER_WIDTH-1:0]                    length,
    input logic [SPEC_SEQUENCE_WIDTH-1:0]                    sequence_number,
    input logic                                              extended,
    input logic [           Channels-1:0]                    settings,
    input logic [           Channels-1:0]                    uncorrectable,
    input logic [           Channels-1:0][COUNTER_WIDTH-1:0] live,

    output logic [        LANES-1:0][SPEC_BANKS-1:0]                      read_enable,
    output logic [BankAddrWidth-1:0]                                      read_addr,
    input  logic [        LANES-1:0][SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] bank_rdata,

    output hdq_word_t spec_word,
    input  logic      spec_ready,
    input  logic      spec_sent,

    output logic                    busy,
    output logic                    done,
    output logic                    error_single,
    output logic                    error_double,
    output logic [ChannelWidth-1:0] error_channel
);

  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned BinWidth = $clog2(BINS);
  localparam int unsigned LaneWidth = (LANES > 1) ? $clog2(LANES) : 1;
  localparam int unsigned PacketWords = 1 + SPEC_HEAD_WORDS + BINS;
  localparam int unsigned WordWidth = $clog2(PacketWords);
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoAddrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = FifoAddrWidth + 1;
  localparam int unsigned PacketCountWidth = ChannelWidth + 1;
  localparam int unsigned StatusPadWidth = STREAM_WIDTH - SPEC_SEQUENCE_WIDTH - 3;
  localparam int unsigned HeaderPadWidth = 26 - 16 - CHANNEL_WIDTH;

  typedef enum logic [2:0] {
    WORD_HEADER,
    WORD_START,
    WORD_LENGTH,
    WORD_LIVE,
    WORD_BIN,
    WORD_STATUS
  } word_kind_e;

  typedef struct packed {
    logic                    valid;
    word_kind_e              kind;
    logic [ChannelWidth-1:0] channel;
    logic                    last;
  } stage_t;

  // Issue
  logic                            issuing;
  logic                            bank_q;
  logic       [  ChannelWidth-1:0] channel;
  logic       [     WordWidth-1:0] word;
  logic       [      Channels-1:0] rest;
  logic       [FifoCountWidth-1:0] reserved;
  logic                            issue;
  word_kind_e                      kind;
  logic                            packet_end;
  logic       [  ChannelWidth-1:0] next_channel;
  logic       [  ChannelWidth-1:0] first_channel;
  logic                            pop;

  assign issue = issuing && 32'(reserved) < FifoDepth;
  assign packet_end = 32'(word) == PacketWords - 1;
  assign next_channel = lowest_set#(Channels)::index(rest);
  assign first_channel = lowest_set#(Channels)::index(mask);

  always_comb begin
    if (32'(word) < SPEC_HEAD_WORDS) begin
      kind = word_kind_e'(word[2:0]);
    end else if (packet_end) begin
      kind = WORD_STATUS;
    end else begin
      kind = WORD_BIN;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing <= 1'b0;
      bank_q  <= 1'b0;
      channel <= '0;
      word    <= '0;
      rest    <= '0;
    end else if (start) begin
      issuing <= mask != '0;
      bank_q  <= bank;
      channel <= first_channel;
      word    <= '0;
      rest    <= mask & ~(Channels'(1) << first_channel);
    end else if (issue) begin
      if (packet_end) begin
        word    <= '0;
        issuing <= rest != '0;
        channel <= next_channel;
        rest    <= rest & ~(Channels'(1) << next_channel);
      end else begin
        word <= word + 1'b1;
      end
    end
  end

  // Bank reads
  logic [LaneWidth-1:0] issue_lane;

  if (LANES > 1) begin : g_lane_index
    assign issue_lane = LaneWidth'(channel >> SlotWidth);
  end else begin : g_one_lane
    assign issue_lane = '0;
  end

  always_comb begin
    read_enable = '0;
    read_enable[issue_lane][bank_q] = issue && kind == WORD_BIN;
  end

  assign read_addr = {channel[SlotWidth-1:0], BinWidth'(word - WordWidth'(SPEC_HEAD_WORDS))};

  // Pipeline: issue, raw code, decode, then into the FIFO
  typedef struct packed {
    word_kind_e              kind;
    logic [ChannelWidth-1:0] channel;
    logic                    last;
  } item_t;

  item_t                         issue_item;
  logic   [       LaneWidth-1:0] read_lane;
  // The read stage's channel picks the lane, and the rest of both stages is for the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          read_valid;
  item_t                         read_item;
  logic                          code_valid;
  item_t                         code_item;
  /* verilator lint_on UNUSEDSIGNAL */
  stage_t                        decode_stage;
  logic                          decode_valid;
  item_t                         decode_item;
  logic   [SPEC_COUNT_WIDTH-1:0] decode_count;
  logic                          decode_single;
  logic                          decode_double;

  assign issue_item = '{kind: kind, channel: channel, last: packet_end};

  if (LANES > 1) begin : g_read_lane
    assign read_lane = LaneWidth'(read_item.channel >> SlotWidth);
  end else begin : g_read_one_lane
    assign read_lane = '0;
  end

  hdq_spectra_decode #(
      .tag_t(item_t)
  ) u_decode (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issue),
      .in_word   (kind == WORD_BIN),
      .in_tag    (issue_item),
      .read_valid(read_valid),
      .read_tag  (read_item),
      .rdata     (bank_rdata[read_lane][bank_q]),
      .code_valid(code_valid),
      .code_tag  (code_item),
      .out_valid (decode_valid),
      .out_tag   (decode_item),
      .out_count (decode_count),
      .out_single(decode_single),
      .out_double(decode_double)
  );

  assign decode_stage = '{
          valid: decode_valid,
          kind: decode_item.kind,
          channel: decode_item.channel,
          last: decode_item.last
      };

  assign error_single  = decode_single;
  assign error_double  = decode_double;
  assign error_channel = decode_stage.channel;

  // Word assembly. An uncorrectable bin goes out as 0 and marks its packet's status.
  logic                    packet_double;
  logic                    status_uncorrectable;
  logic [STREAM_WIDTH-1:0] assembled;

  assign status_uncorrectable = uncorrectable[decode_stage.channel] || packet_double;

  always_comb begin
    unique case (decode_stage.kind)
      WORD_HEADER:
      assembled = {
        1'b0,
        INSTANCE_ID_WIDTH'(0),
        PACKET_SPEC,
        HeaderPadWidth'(0),
        CHANNEL_WIDTH'(decode_stage.channel),
        start_time[TIME_WIDTH-1-:16]
      };
      WORD_START: assembled = start_time[STREAM_WIDTH-1:0];
      WORD_LENGTH: assembled = length;
      WORD_LIVE: assembled = live[decode_stage.channel];
      WORD_BIN: assembled = decode_double ? '0 : decode_count;
      default:
      assembled = {
        sequence_number,
        StatusPadWidth'(0),
        extended,
        status_uncorrectable,
        settings[decode_stage.channel]
      };
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_double <= 1'b0;
    end else if (decode_stage.valid && decode_stage.kind == WORD_STATUS) begin
      packet_double <= 1'b0;
    end else if (decode_double) begin
      packet_double <= 1'b1;
    end
  end

  // Prefetch FIFO
  logic [     FifoDepth-1:0][STREAM_WIDTH-1:0] fifo_data;
  logic [     FifoDepth-1:0]                   fifo_last;
  logic [ FifoAddrWidth-1:0]                   write_pointer;
  logic [ FifoAddrWidth-1:0]                   read_pointer;
  logic [FifoCountWidth-1:0]                   fifo_count;
  logic                                        push;

  assign push = decode_stage.valid;
  assign pop  = spec_ready && fifo_count != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_data     <= '0;
      fifo_last     <= '0;
      write_pointer <= '0;
      read_pointer  <= '0;
      fifo_count    <= '0;
      reserved      <= '0;
    end else begin
      if (push) begin
        fifo_data[write_pointer] <= assembled;
        fifo_last[write_pointer] <= decode_stage.last;
        write_pointer            <= write_pointer + 1'b1;
      end
      if (pop) begin
        read_pointer <= read_pointer + 1'b1;
      end
      fifo_count <= fifo_count + FifoCountWidth'(push) - FifoCountWidth'(pop);
      reserved   <= reserved + FifoCountWidth'(issue) - FifoCountWidth'(pop);
    end
  end

  assign spec_word = '{
          valid: fifo_count != '0,
          last: fifo_last[read_pointer],
          data: fifo_data[read_pointer]
      };

  // Packets on their way to the port
  logic                        active;
  logic [PacketCountWidth-1:0] outstanding;

  assign done = active && !issuing && spec_sent && outstanding == PacketCountWidth'(1);
  assign busy = active;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      outstanding <= '0;
    end else begin
      if (start) begin
        active <= 1'b1;
      end else if (done) begin
        active <= 1'b0;
      end
      outstanding <= outstanding + PacketCountWidth'(issue && packet_end) -
          PacketCountWidth'(spec_sent);
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !active && mask != '0)
  else $error("hdq_spectra_readout: start while a readout runs or with an empty mask");

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(fifo_count) < FifoDepth || pop)
  else $error("hdq_spectra_readout: prefetch FIFO overflows");

  a_take_valid :
  assert property (@(posedge clk) disable iff (!rst_n) spec_ready |-> spec_word.valid)
  else $error("hdq_spectra_readout: spec_ready without a word");

  a_packet_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      spec_ready && !spec_word.last |=> spec_word.valid)
  else $error("hdq_spectra_readout: valid dropped inside a spectrum packet");

  a_sent_outstanding :
  assert property (@(posedge clk) disable iff (!rst_n) spec_sent |-> active && outstanding != '0)
  else $error("hdq_spectra_readout: spec_sent without a packet on its way");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= FifoDepth)
  else $error("hdq_spectra_readout: %0d words reserved", reserved);

`endif

endmodule
