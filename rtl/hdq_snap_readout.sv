// Waveform packets of a frozen record, one per enabled capture channel in capture-channel order.
// We issue one word a cycle while the prefetch FIFO has room for everything in flight, and each
// word goes through the spectra's read and decode stage, so a packet the scheduler has started
// never runs dry. The status word comes last through the same stage and so carries the SECDED
// findings of its packet. A cut (ABORT or ARM) lets the packet on the stream finish and drops
// everything behind it.
module hdq_snap_readout
  import hdq_pkg::*;
#(
    parameter  int unsigned CAPTURES      = 4,
    parameter  int unsigned REGION_WORDS  = 512,
    parameter  int unsigned HEAD_WORDS    = 4,
    parameter  int unsigned CORRECTED_BIT = 0,
    parameter  int unsigned DOUBLE_BIT    = 1,
    localparam int unsigned CaptureWidth  = $clog2(CAPTURES),
    localparam int unsigned RegionWidth   = $clog2(REGION_WORDS),
    localparam int unsigned AddrWidth     = CaptureWidth + RegionWidth,
    localparam int unsigned PacketWidth   = $clog2(HEAD_WORDS + REGION_WORDS + 2)
) (
    input logic clk,
    input logic rst_n,

    // Record, steady from start to done
    input logic                                                   start,
    input logic [CAPTURES-1:0]                                    enable,
    input logic [RegionWidth-1:0]                                 first_word,
    input logic [PacketWidth-1:0]                                 sample_words,
    input logic [CAPTURES-1:0][  HEAD_WORDS-1:0][STREAM_WIDTH-1:0] head,
    input logic [CAPTURES-1:0][STREAM_WIDTH-1:0]                  status,

    // ABORT or ARM while the record is sent
    input logic cut,

    output logic                       read_enable,
    output logic [      AddrWidth-1:0] read_addr,
    input  logic [SPEC_CODE_WIDTH-1:0] rdata,

    output hdq_word_t                   wave_word,
    output logic      [PacketWidth-1:0] wave_words,
    input  logic                        wave_ready,
    input  logic                        wave_sent,

    output logic on_stream,
    output logic busy,
    output logic done,
    output logic error_single,
    output logic error_double
);

  localparam int unsigned HeadWidth = (HEAD_WORDS > 1) ? $clog2(HEAD_WORDS) : 1;
  localparam int unsigned FifoDepth = 8;
  localparam int unsigned FifoAddrWidth = $clog2(FifoDepth);
  localparam int unsigned FifoCountWidth = FifoAddrWidth + 1;
  localparam int unsigned LeadWidth = 2;
  localparam int unsigned UnsentWidth = 2;

  typedef enum logic [1:0] {
    WORD_HEAD,
    WORD_SAMPLE,
    WORD_STATUS
  } word_kind_e;

  typedef struct packed {
    word_kind_e              kind;
    logic [CaptureWidth-1:0] capture;
    logic [HeadWidth-1:0]    head_index;
    logic                    last;
  } item_t;

  function automatic logic [CaptureWidth-1:0] lowest_capture(input logic [CAPTURES-1:0] captures);
    logic [CaptureWidth-1:0] found;
    found = '0;
    for (int index = CAPTURES - 1; index >= 0; index--) begin
      if (captures[index]) begin
        found = CaptureWidth'(index);
      end
    end
    return found;
  endfunction

  // Issue
  logic                            active;
  logic                            issuing;
  logic       [  CaptureWidth-1:0] capture;
  logic       [   PacketWidth-1:0] word;
  logic       [   PacketWidth-1:0] status_index;
  logic       [   RegionWidth-1:0] pointer;
  logic       [      CAPTURES-1:0] rest;
  logic       [FifoCountWidth-1:0] in_flight;
  logic       [FifoCountWidth-1:0] fifo_count;
  logic       [FifoCountWidth-1:0] reserved;
  logic                            issue;
  logic                            packet_end;
  word_kind_e                      kind;
  logic       [  CaptureWidth-1:0] next_capture;
  logic       [  CaptureWidth-1:0] first_capture;

  // Cut bookkeeping
  logic                            out_started;
  logic                            cutting;
  logic                            discarding;
  logic       [     LeadWidth-1:0] lead;
  logic                            cut_now;
  logic                            issue_stops;
  logic                            enter_discard;
  logic                            taken_last;

  assign reserved = in_flight + fifo_count;
  assign issue = issuing && 32'(reserved) < FifoDepth;
  assign packet_end = word == status_index;
  assign next_capture = lowest_capture(rest);
  assign first_capture = lowest_capture(enable);

  always_comb begin
    if (32'(word) < HEAD_WORDS) begin
      kind = WORD_HEAD;
    end else if (packet_end) begin
      kind = WORD_STATUS;
    end else begin
      kind = WORD_SAMPLE;
    end
  end

  // A cut keeps the packet that has a word on the stream. The issue then runs to the end of
  // that packet if it is still inside it, and stops at once if it has moved on.
  assign cut_now = cut && active && !cutting;
  assign issue_stops = cut_now && (!out_started || lead != '0);
  assign enter_discard = cut_now ? !out_started || taken_last :
      cutting && !discarding && taken_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issuing      <= 1'b0;
      capture      <= '0;
      word         <= '0;
      status_index <= '0;
      pointer      <= '0;
      rest         <= '0;
    end else if (start) begin
      issuing      <= enable != '0;
      capture      <= first_capture;
      word         <= '0;
      status_index <= PacketWidth'(HEAD_WORDS) + sample_words;
      pointer      <= first_word;
      rest         <= enable & ~(CAPTURES'(1) << first_capture);
    end else begin
      if (issue) begin
        if (packet_end) begin
          word    <= '0;
          pointer <= first_word;
          issuing <= rest != '0 && !cut_now && !cutting;
          capture <= next_capture;
          rest    <= rest & ~(CAPTURES'(1) << next_capture);
        end else begin
          word <= word + 1'b1;
          if (kind == WORD_SAMPLE) begin
            pointer <= pointer + 1'b1;
          end
        end
      end
      if (issue_stops) begin
        issuing <= 1'b0;
      end
    end
  end

  // Ring reads
  assign read_enable = issue && kind == WORD_SAMPLE;
  assign read_addr   = {capture, pointer};

  // Read and decode, shared with the spectra
  item_t                         issue_item;
  // Only the proof and the assertions look at the earlier stages
  /* verilator lint_off UNUSEDSIGNAL */
  logic                          read_valid;
  item_t                         read_item;
  logic                          code_valid;
  item_t                         code_item;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                          decode_valid;
  item_t                         decode_item;
  logic   [SPEC_COUNT_WIDTH-1:0] decode_data;
  logic                          decode_single;
  logic                          decode_double;

  assign issue_item = '{
          kind: kind,
          capture: capture,
          head_index: HeadWidth'(word),
          last: packet_end
      };

  hdq_spectra_decode #(
      .tag_t(item_t)
  ) u_decode (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (issue),
      .in_word   (kind == WORD_SAMPLE),
      .in_tag    (issue_item),
      .read_valid(read_valid),
      .read_tag  (read_item),
      .rdata     (rdata),
      .code_valid(code_valid),
      .code_tag  (code_item),
      .out_valid (decode_valid),
      .out_tag   (decode_item),
      .out_count (decode_data),
      .out_single(decode_single),
      .out_double(decode_double)
  );

  // Word assembly. An uncorrectable word goes out as 0, and its packet's status says so.
  logic                    packet_single;
  logic                    packet_double;
  logic [STREAM_WIDTH-1:0] assembled;

  always_comb begin
    unique case (decode_item.kind)
      WORD_HEAD: assembled = head[decode_item.capture][decode_item.head_index];
      WORD_SAMPLE: assembled = decode_double ? '0 : decode_data;
      default: begin
        assembled = status[decode_item.capture];
        assembled[CORRECTED_BIT] = status[decode_item.capture][CORRECTED_BIT] ||
            packet_single;
        assembled[DOUBLE_BIT] =
            status[decode_item.capture][DOUBLE_BIT] || packet_double;
      end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_single <= 1'b0;
      packet_double <= 1'b0;
    end else if (start || (decode_valid && decode_item.kind == WORD_STATUS)) begin
      packet_single <= 1'b0;
      packet_double <= 1'b0;
    end else begin
      packet_single <= packet_single || decode_single;
      packet_double <= packet_double || decode_double;
    end
  end

  // Prefetch FIFO. Each entry keeps the SECDED findings of its word, which count when the
  // word goes out on the stream, so a word dropped by a cut is never counted.
  logic [     FifoDepth-1:0][STREAM_WIDTH-1:0] fifo_data;
  logic [     FifoDepth-1:0]                   fifo_last;
  logic [     FifoDepth-1:0]                   fifo_single;
  logic [     FifoDepth-1:0]                   fifo_double;
  logic [ FifoAddrWidth-1:0]                   write_pointer;
  logic [ FifoAddrWidth-1:0]                   read_pointer;
  logic                                        push;
  logic                                        present;
  logic                                        take;

  assign push = decode_valid && !discarding;
  assign present = fifo_count != '0 && !discarding && !(cut_now && !out_started);
  assign take = wave_ready && present;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_data     <= '0;
      fifo_last     <= '0;
      fifo_single   <= '0;
      fifo_double   <= '0;
      write_pointer <= '0;
      read_pointer  <= '0;
      fifo_count    <= '0;
      in_flight     <= '0;
    end else begin
      if (push) begin
        fifo_data[write_pointer]   <= assembled;
        fifo_last[write_pointer]   <= decode_item.last;
        fifo_single[write_pointer] <= decode_single;
        fifo_double[write_pointer] <= decode_double;
        write_pointer              <= write_pointer + 1'b1;
      end
      if (enter_discard) begin
        read_pointer <= write_pointer + FifoAddrWidth'(push);
        fifo_count   <= '0;
      end else begin
        if (take) begin
          read_pointer <= read_pointer + 1'b1;
        end
        fifo_count <= fifo_count + FifoCountWidth'(push) - FifoCountWidth'(take);
      end
      in_flight <= in_flight + FifoCountWidth'(issue) - FifoCountWidth'(decode_valid);
    end
  end

  assign wave_word = '{
          valid: present,
          last: fifo_last[read_pointer],
          data: fifo_data[read_pointer]
      };

  assign error_single = take && fifo_single[read_pointer];
  assign error_double = take && fifo_double[read_pointer];

  // Packets between issue and stream. The lead counts packets whose status word was issued
  // but not yet taken, so it is 0 while the issue is inside the packet at the FIFO head.
  logic [UnsentWidth-1:0] unsent;

  assign taken_last = take && wave_word.last;
  assign on_stream = out_started || unsent != '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      out_started <= 1'b0;
      cutting     <= 1'b0;
      discarding  <= 1'b0;
      lead        <= '0;
      unsent      <= '0;
      wave_words  <= '0;
    end else begin
      if (start) begin
        active     <= 1'b1;
        wave_words <= PacketWidth'(HEAD_WORDS + 1) + sample_words;
      end else if (done || (cut_now && !on_stream)) begin
        active <= 1'b0;
      end

      if (take) begin
        out_started <= !wave_word.last;
      end

      unsent <= unsent + UnsentWidth'(taken_last) - UnsentWidth'(wave_sent);

      if (start || enter_discard) begin
        lead <= '0;
      end else begin
        lead <= lead + LeadWidth'(issue && packet_end) - LeadWidth'(taken_last);
      end

      if (start || done) begin
        cutting <= 1'b0;
      end else if (cut_now) begin
        cutting <= 1'b1;
      end

      // The drop ends once nothing is in flight behind it
      if (enter_discard) begin
        discarding <= 1'b1;
      end else if (discarding && !issuing && in_flight == '0) begin
        discarding <= 1'b0;
      end
    end
  end

  assign busy = active;
  assign done = active && !issuing && unsent == '0 && !out_started &&
      (discarding || (fifo_count == '0 && in_flight == '0));

`ifndef SYNTHESIS
  // Assertions
  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> !active && !discarding && enable != '0)
  else $error("hdq_snap_readout: start while a readout runs or drops, or with no capture channel");

  a_words_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      start |-> sample_words != '0 && 32'(sample_words) <= REGION_WORDS)
  else $error("hdq_snap_readout: %0d sample words in a %0d-word region", sample_words,
               REGION_WORDS);

  a_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> 32'(fifo_count) < FifoDepth || take)
  else $error("hdq_snap_readout: prefetch FIFO overflows");

  a_reserved_bound :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(reserved) <= FifoDepth)
  else $error("hdq_snap_readout: %0d words reserved", reserved);

  a_ready_valid :
  assert property (@(posedge clk) disable iff (!rst_n) wave_ready |-> wave_word.valid)
  else $error("hdq_snap_readout: wave_ready without a word");

  // A started packet has its next word ready in the cycle after each word is taken
  a_packet_unbroken :
  assert property (@(posedge clk) disable iff (!rst_n)
      take && !wave_word.last |=> wave_word.valid)
  else $error("hdq_snap_readout: valid dropped inside a waveform packet");

  a_sent_taken :
  assert property (@(posedge clk) disable iff (!rst_n) wave_sent |-> unsent != '0 || taken_last)
  else $error("hdq_snap_readout: wave_sent without a packet on its way");

  a_lead_bound :
  assert property (@(posedge clk) disable iff (!rst_n) lead <= LeadWidth'(2))
  else $error("hdq_snap_readout: issue %0d packets ahead of the stream", lead);

  a_read_in_readout :
  assert property (@(posedge clk) disable iff (!rst_n) read_enable |-> active)
  else $error("hdq_snap_readout: ring read outside a readout");

  a_no_word_after_done :
  assert property (@(posedge clk) disable iff (!rst_n) !active |-> !wave_word.valid && !issuing)
  else $error("hdq_snap_readout: a word or a read without a readout");

  a_wait_on_stream :
  assert property (@(posedge clk) disable iff (!rst_n) cutting && active |-> on_stream || done)
  else $error("hdq_snap_readout: waiting for a packet that is not on the stream");
`endif

  if (CAPTURES < 2 || (1 << CaptureWidth) != CAPTURES) begin : g_captures_check
    $error("hdq_snap_readout: %0d capture channels, a power of two from 2 is needed", CAPTURES);
  end

endmodule
