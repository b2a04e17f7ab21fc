// Per-channel counters, the counter read port and the engineering packet.
// Increments are registered on entry, and RESIDENT is a counter of its own that moves
// by flux - lost - sent, so no read needs a subtraction. A read of FLUX latches the
// channel's group. At an engineering grant we load a bank of words that shifts out in
// packet order, its counter words taken two cycles later, once they hold the grant
// cycle's increments.
module hdq_rates
  import hdq_pkg::*;
#(
    parameter type cnt_req_t = hdq_cnt_req_t,
    parameter type cnt_rsp_t = hdq_cnt_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t  cfg,
    input hdq_time_t time_code,

    // Increments
    input hdq_count_inc_t [NUM_CHANNELS-1:0]                   count_inc,
    input logic           [NUM_CHANNELS-1:0]                   merged_inc,
    input logic           [NUM_CHANNELS-1:0]                   vetoed_inc,
    input hdq_ch_status_t [   NUM_LANES-1:0]                   lane_status,
    input logic           [NUM_CHANNELS-1:0][SAMPLE_WIDTH-1:0] baseline,
    input hdq_status_t                                         status,
    input logic           [ COUNT_WIDTH-1:0]                   free_count,

    // Counter reads from control
    input  cnt_req_t cnt_req,
    output cnt_rsp_t cnt_rsp,

    // Engineering packet
    output logic      eng_pending,
    input  logic      eng_grant,
    output hdq_word_t eng_word,
    input  logic      eng_ready,
    output logic      eng_merged,

    // Millisecond grid and live time for the spectra
    output logic                                       ms_tick,
    output logic [NUM_CHANNELS-1:0][COUNTER_WIDTH-1:0] live_count
);

  localparam int unsigned ChannelFields = CNT_VETOED + 1;
  localparam int unsigned FieldWidth = 4;
  localparam int unsigned CounterStrideShift = $clog2(COUNTER_STRIDE);
  localparam int unsigned ErrorCountWidth = 8;
  localparam int unsigned BaselineWords = NUM_CHANNELS / 2;
  localparam int unsigned TimeWords = 2;
  localparam int unsigned TailWords = 2;
  localparam int unsigned BankWords = TimeWords + NUM_CHANNELS * ChannelFields + BaselineWords +
      TailWords;
  localparam int unsigned PacketWords = 1 + BankWords;
  localparam int unsigned WordIndexWidth = $clog2(PacketWords);
  localparam int unsigned BankCounterBase = TimeWords;
  localparam int unsigned BankBaselineBase = BankCounterBase + NUM_CHANNELS * ChannelFields;
  localparam int unsigned BankStatusWord = BankBaselineBase + BaselineWords;
  localparam int unsigned BankErrorWord = BankStatusWord + 1;
  localparam int unsigned SampleCountWidth = $clog2(SAMPLES_PER_MS);
  localparam int unsigned PeriodWidth = $bits(cfg.sys.eng_period_ms);
  localparam int unsigned SequenceWidth = 16;
  localparam int unsigned FreeFieldWidth = 16;

  localparam int unsigned DeltaWidth = 4;
  localparam int unsigned LowWidth = COUNTER_WIDTH / 2;
  localparam int unsigned LookAheadBits = 2;
  localparam int unsigned EdgeWidth = LookAheadBits + 3;

  typedef logic [COUNTER_WIDTH-1:0] counter_t;
  typedef logic [STREAM_WIDTH-1:0] word_t;

  typedef struct packed {
    counter_t flux;
    counter_t lost;
    counter_t sent;
    counter_t resident;
    counter_t live;
    counter_t normal;
    counter_t ultrawide;
    counter_t saturated;
    counter_t pileup;
    counter_t merged;
    counter_t vetoed;
  } counter_group_t;

  // Bits above the lowest two of a counter's low half
  typedef struct packed {
    logic ones;
    logic zeros;
  } low_flags_t;

  typedef struct packed {
    logic [ErrorCountWidth-1:0] eng_merged;
    logic [ErrorCountWidth-1:0] time_drops;
    logic [ErrorCountWidth-1:0] double_error;
    logic [ErrorCountWidth-1:0] single_error;
  } error_counts_t;

  typedef struct packed {
    logic                     is_event;
    logic [1:0]               instance_id;
    packet_type_e             packet_type;
    logic [9:0]               reserved;
    logic [SequenceWidth-1:0] sequence_number;
  } eng_header_t;

  typedef struct packed {
    logic [FreeFieldWidth-1:0] free_entries;
    logic [7:0]                reserved;
    logic [NUM_LANES-1:0]      align_error;
    logic [NUM_LANES-1:0]      lane_locked;
  } eng_status_t;

  function automatic logic [ErrorCountWidth-1:0] saturating_inc(
      input logic [ErrorCountWidth-1:0] count, input logic increment);
    return (increment && count != '1) ? count + 1'b1 : count;
  endfunction

  function automatic logic is_counter_word(input int unsigned index);
    return index >= BankCounterBase && index < BankBaselineBase;
  endfunction

  // Counters in packet order
  function automatic counter_t [ChannelFields-1:0] group_words(input counter_group_t group);
    counter_t [ChannelFields-1:0] words;
    words[CNT_FLUX]      = group.flux;
    words[CNT_LOST]      = group.lost;
    words[CNT_SENT]      = group.sent;
    words[CNT_RESIDENT]  = group.resident;
    words[CNT_LIVE]      = group.live;
    words[CNT_NORMAL]    = group.normal;
    words[CNT_ULTRAWIDE] = group.ultrawide;
    words[CNT_SATURATED] = group.saturated;
    words[CNT_PILEUP]    = group.pileup;
    words[CNT_MERGED]    = group.merged;
    words[CNT_VETOED]    = group.vetoed;
    return words;
  endfunction

  function automatic counter_group_t group_from_words(input counter_t [ChannelFields-1:0] words);
    counter_group_t group;
    group.flux      = words[CNT_FLUX];
    group.lost      = words[CNT_LOST];
    group.sent      = words[CNT_SENT];
    group.resident  = words[CNT_RESIDENT];
    group.live      = words[CNT_LIVE];
    group.normal    = words[CNT_NORMAL];
    group.ultrawide = words[CNT_ULTRAWIDE];
    group.saturated = words[CNT_SATURATED];
    group.pileup    = words[CNT_PILEUP];
    group.merged    = words[CNT_MERGED];
    group.vetoed    = words[CNT_VETOED];
    return group;
  endfunction

  function automatic low_flags_t low_flags_of(input logic [LowWidth-1:LookAheadBits] upper);
    return '{ones: &upper, zeros: ~|upper};
  endfunction

  // One counter plus a signed step of -4 to +4
  function automatic counter_t counter_step(input counter_t count, input low_flags_t flags,
                                            input logic [DeltaWidth-1:0] step);
    logic [LowWidth-1:0] low;
    logic [LowWidth-1:0] high;
    logic signed [EdgeWidth-1:0] edge_sum;
    logic carry;
    logic borrow;

    low = count[LowWidth-1:0] + LowWidth'(signed'(step));
    edge_sum = $signed(EdgeWidth'(count[LookAheadBits-1:0])) + EdgeWidth'(signed'(step));
    carry = flags.ones && int'(edge_sum) >= 2 ** LookAheadBits;
    borrow = flags.zeros && int'(edge_sum) < 0;
    high = count[COUNTER_WIDTH-1:LowWidth] + {{(LowWidth - 1) {borrow}}, carry || borrow};
    return {high, low};
  endfunction

  // Change of RESIDENT in one cycle, from -4 to +1
  function automatic logic [DeltaWidth-1:0] resident_delta(input logic flux, input logic [1:0] lost,
                                                           input logic sent);
    return DeltaWidth'(flux) - DeltaWidth'(lost) - DeltaWidth'(sent);
  endfunction

  // Increments enter through a register, so each counter adder has a whole cycle
  // even when an increment comes from a stream handshake late in its cycle. The
  // RESIDENT delta is summed before that register, which leaves its counter one
  // two-input add, the same as the others.
  hdq_count_inc_t [NUM_CHANNELS-1:0]                 count_inc_q;
  logic           [NUM_CHANNELS-1:0][DeltaWidth-1:0] resident_delta_q;
  logic           [NUM_CHANNELS-1:0]                 merged_inc_q;
  logic           [NUM_CHANNELS-1:0]                 vetoed_inc_q;
  logic           [NUM_CHANNELS-1:0]                 live_inc;
  logic           [NUM_CHANNELS-1:0]                 live_inc_q;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      live_inc[channel] = lane_status[channel/NUM_SLOTS].valid &&
          lane_status[channel/NUM_SLOTS].live &&
          lane_status[channel/NUM_SLOTS].slot == SLOT_WIDTH'(channel % NUM_SLOTS);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_inc_q <= '0;
      resident_delta_q <= '0;
      merged_inc_q <= '0;
      vetoed_inc_q <= '0;
      live_inc_q <= '0;
    end else begin
      count_inc_q <= count_inc;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        resident_delta_q[channel] <= resident_delta(
            count_inc[channel].flux, count_inc[channel].lost, count_inc[channel].sent);
      end
      merged_inc_q <= merged_inc;
      vetoed_inc_q <= vetoed_inc;
      live_inc_q   <= live_inc;
    end
  end

  // Counters
  //
  // Each counter is added in two 16-bit halves within one cycle, so the whole
  // value is still a plain register. The high half takes its carry or borrow from
  // two flags on the low half that are registered along with it, which keeps the
  // low half's adder out of the high half's path. A step of at most 4 either way
  // leaves the low half only when its bits above the lowest two are all ones or
  // all zeros.
  counter_group_t [NUM_CHANNELS-1:0]                                    counters;
  counter_group_t [NUM_CHANNELS-1:0]                                    counters_next;
  logic           [NUM_CHANNELS-1:0][ChannelFields-1:0][DeltaWidth-1:0] steps;
  low_flags_t     [NUM_CHANNELS-1:0][ChannelFields-1:0]                 low_flags;
  low_flags_t     [NUM_CHANNELS-1:0][ChannelFields-1:0]                 low_flags_next;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      steps[channel][CNT_FLUX]      = DeltaWidth'(count_inc_q[channel].flux);
      steps[channel][CNT_LOST]      = DeltaWidth'(count_inc_q[channel].lost);
      steps[channel][CNT_SENT]      = DeltaWidth'(count_inc_q[channel].sent);
      steps[channel][CNT_RESIDENT]  = resident_delta_q[channel];
      steps[channel][CNT_LIVE]      = DeltaWidth'(live_inc_q[channel]);
      steps[channel][CNT_NORMAL]    = DeltaWidth'(count_inc_q[channel].normal);
      steps[channel][CNT_ULTRAWIDE] = DeltaWidth'(count_inc_q[channel].ultrawide);
      steps[channel][CNT_SATURATED] = DeltaWidth'(count_inc_q[channel].saturated);
      steps[channel][CNT_PILEUP]    = DeltaWidth'(count_inc_q[channel].pileup);
      steps[channel][CNT_MERGED]    = DeltaWidth'(merged_inc_q[channel]);
      steps[channel][CNT_VETOED]    = DeltaWidth'(vetoed_inc_q[channel]);
    end
  end

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      counter_t [ChannelFields-1:0] words;
      counter_t [ChannelFields-1:0] words_next;
      words = group_words(counters[channel]);
      for (int field = 0; field < ChannelFields; field++) begin
        words_next[field] =
            counter_step(words[field], low_flags[channel][field], steps[channel][field]);
        low_flags_next[channel][field] = low_flags_of(words_next[field][LowWidth-1:LookAheadBits]);
      end
      counters_next[channel] = group_from_words(words_next);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counters <= '0;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        for (int field = 0; field < ChannelFields; field++) begin
          low_flags[channel][field] <= '{ones: 1'b0, zeros: 1'b1};
        end
      end
    end else begin
      counters  <= counters_next;
      low_flags <= low_flags_next;
    end
  end

  // Engineering period and request
  logic [SampleCountWidth-1:0] sample_in_ms;
  logic [     PeriodWidth-1:0] ms_in_period;
  logic                        ms_end;
  logic                        period_tick;
  logic                        merge_now;

  assign ms_end = time_code.sample_start && sample_in_ms == SampleCountWidth'(SAMPLES_PER_MS - 1);
  assign period_tick = ms_end && {1'b0, ms_in_period} + 1'b1 >= {1'b0, cfg.sys.eng_period_ms};
  assign merge_now = period_tick && eng_pending && !eng_grant;
  assign ms_tick = ms_end;

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_live_count
    assign live_count[channel] = counters[channel].live;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_in_ms <= '0;
      ms_in_period <= '0;
      eng_pending  <= 1'b0;
      eng_merged   <= 1'b0;
    end else begin
      if (time_code.sample_start) begin
        sample_in_ms <= ms_end ? '0 : sample_in_ms + 1'b1;
      end
      if (ms_end) begin
        ms_in_period <= period_tick ? '0 : ms_in_period + 1'b1;
      end
      eng_pending <= period_tick || (eng_pending && !eng_grant);
      eng_merged  <= merge_now;
    end
  end

  // Error counts
  error_counts_t error_counts;
  error_counts_t error_counts_next;

  typedef saturating#(ErrorCountWidth, TIME_DROP_WIDTH) error_counter;

  always_comb begin
    error_counts_next.single_error =
        error_counter::add(error_counts.single_error, TIME_DROP_WIDTH'(status.single_errors));
    error_counts_next.double_error = saturating_inc(error_counts.double_error, status.double_error);
    error_counts_next.time_drops = error_counter::add(error_counts.time_drops, status.time_fifo_drops);
    error_counts_next.eng_merged = saturating_inc(error_counts.eng_merged, merge_now);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_counts <= '0;
    end else begin
      error_counts <= error_counts_next;
    end
  end

  // Counter reads, stage 0: channel, group latch and counter
  logic                               request_counter;
  logic           [CHANNEL_WIDTH-1:0] request_channel;
  logic           [   FieldWidth-1:0] request_field;
  logic                               latch_valid;
  logic           [CHANNEL_WIDTH-1:0] latch_channel;
  counter_group_t                     latch_group;
  logic           [ SAMPLE_WIDTH-1:0] latch_baseline;
  logic                               use_latch;
  counter_group_t                     read_group;
  logic           [ SAMPLE_WIDTH-1:0] read_baseline;
  counter_t                           read_value;

  assign request_counter = cnt_req.addr[11:10] == REG_COUNTER_BASE[11:10];
  assign request_channel = cnt_req.addr[CounterStrideShift+:CHANNEL_WIDTH];
  assign request_field = cnt_req.addr[2+:FieldWidth];
  assign use_latch = latch_valid && latch_channel == request_channel &&
      request_field != FieldWidth'(CNT_FLUX);
  assign read_group = use_latch ? latch_group : counters[request_channel];
  assign read_baseline = use_latch ? latch_baseline : baseline[request_channel];

  always_comb begin
    read_value = '0;
    if (!request_counter) begin
      read_value = (cnt_req.addr == REG_ERROR_COUNTS) ? counter_t'(error_counts) : '0;
    end else begin
      case (int'(request_field))
        CNT_FLUX: read_value = read_group.flux;
        CNT_LOST: read_value = read_group.lost;
        CNT_SENT: read_value = read_group.sent;
        CNT_RESIDENT: read_value = read_group.resident;
        CNT_LIVE: read_value = read_group.live;
        CNT_NORMAL: read_value = read_group.normal;
        CNT_ULTRAWIDE: read_value = read_group.ultrawide;
        CNT_SATURATED: read_value = read_group.saturated;
        CNT_PILEUP: read_value = read_group.pileup;
        CNT_MERGED: read_value = read_group.merged;
        CNT_VETOED: read_value = read_group.vetoed;
        CNT_BASELINE: read_value = counter_t'(signed'(read_baseline));
        default: read_value = '0;
      endcase
    end
  end

  // The answer is registered once more, because the counter bank is wide and lies
  // far from control.
  logic     stage_valid;
  counter_t stage_value;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      latch_valid    <= 1'b0;
      latch_channel  <= '0;
      latch_group    <= '0;
      latch_baseline <= '0;
      stage_valid    <= 1'b0;
      stage_value    <= '0;
      cnt_rsp.valid  <= 1'b0;
      cnt_rsp.data   <= '0;
    end else begin
      if (cnt_req.valid && request_counter && request_field == FieldWidth'(CNT_FLUX)) begin
        latch_valid    <= 1'b1;
        latch_channel  <= request_channel;
        latch_group    <= counters[request_channel];
        latch_baseline <= baseline[request_channel];
      end

      stage_valid   <= cnt_req.valid;
      stage_value   <= read_value;
      cnt_rsp.valid <= stage_valid;
      cnt_rsp.data  <= stage_value;
    end
  end

  // Engineering snapshot, in packet order without the header. The counter words are
  // loaded two cycles after the grant, the others in the grant cycle.
  word_t       [BankWords-1:0] snapshot;
  eng_status_t                 snapshot_status;

  always_comb begin
    snapshot_status              = '0;
    snapshot_status.free_entries = FreeFieldWidth'(free_count);
    snapshot_status.align_error  = status.align_error;
    snapshot_status.lane_locked  = status.lane_locked;

    snapshot[0]                  = word_t'(time_code.sample_count[TIME_WIDTH-1:HALF_TIME_WIDTH]);
    snapshot[1]                  = {4'd0, time_code.sample_count[HALF_TIME_WIDTH-1:0], 4'd0};
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      snapshot[BankCounterBase+channel*ChannelFields+:ChannelFields] =
          group_words(counters[channel]);
    end
    for (int pair = 0; pair < BaselineWords; pair++) begin
      snapshot[BankBaselineBase+pair] = {baseline[2*pair+1], baseline[2*pair]};
    end
    snapshot[BankStatusWord] = snapshot_status;
    snapshot[BankErrorWord]  = error_counts_next;
  end

  // Packet serializer
  word_t       [     BankWords-1:0] bank;
  logic                             waiting;
  logic                             loading;
  logic                             streaming;
  logic        [WordIndexWidth-1:0] word_index;
  logic        [ SequenceWidth-1:0] sequence_number;
  logic                             advance;
  eng_header_t                      header;

  assign advance = !eng_word.valid || eng_ready;

  always_comb begin
    header                 = '0;
    header.packet_type     = PACKET_ENG;
    header.sequence_number = sequence_number;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank            <= '0;
      waiting         <= 1'b0;
      loading         <= 1'b0;
      streaming       <= 1'b0;
      word_index      <= '0;
      sequence_number <= '0;
      eng_word        <= '0;
    end else if (eng_grant) begin
      for (int index = 0; index < BankWords; index++) begin
        if (!is_counter_word(index)) begin
          bank[index] <= snapshot[index];
        end
      end
      waiting <= 1'b1;
    end else if (waiting) begin
      waiting <= 1'b0;
      loading <= 1'b1;
    end else if (loading) begin
      for (int index = 0; index < BankWords; index++) begin
        if (is_counter_word(index)) begin
          bank[index] <= snapshot[index];
        end
      end
      loading         <= 1'b0;
      streaming       <= 1'b1;
      word_index      <= WordIndexWidth'(1);
      sequence_number <= sequence_number + 1'b1;
      eng_word.valid  <= 1'b1;
      eng_word.last   <= 1'b0;
      eng_word.data   <= header;
    end else if (advance) begin
      eng_word.valid <= streaming;
      eng_word.last  <= streaming && word_index == WordIndexWidth'(PacketWords - 1);
      eng_word.data  <= streaming ? bank[0] : '0;
      if (streaming) begin
        bank[BankWords-2:0] <= bank[BankWords-1:1];
        bank[BankWords-1]   <= '0;
        word_index          <= word_index + 1'b1;
        streaming           <= word_index != WordIndexWidth'(PacketWords - 1);
      end
    end
  end

  logic unused_inputs;
  assign unused_inputs = ^{
    cfg.ch,
    cfg.sys.cpd_mask,
    cfg.sys.veto_discard,
    cfg.sys.pair_window,
    cfg.sys.pairs,
    cfg.sys.link_budget,
    cfg.sys.budget_burst,
    cfg.sys.min_reserve,
    cfg.sys.share,
    cfg.sys.ramp,
    cfg.sys.lfsr_seed,
    time_code.locked,
    time_code.phase,
    status.pattern_error,
    status.buffer_ready,
    status.flush_busy,
    status.eng_merged,
    status.pipeline_empty,
    status.spec,
    status.burst_trigger
  };

`ifndef SYNTHESIS
  initial begin
    a_packet_words :
    assert (PacketWords == 189)
    else $error("hdq_rates: engineering packet of %0d words", PacketWords);
  end

  a_eng_word_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_word.valid && !eng_ready && !eng_grant |=> $stable(
      eng_word
  ))
  else $error("hdq_rates: engineering word changed before its handshake");

  a_grant_pending :
  assert property (@(posedge clk) disable iff (!rst_n) eng_grant |-> eng_pending)
  else $error("hdq_rates: grant without a pending request");

  a_grant_idle :
  assert property (@(posedge clk) disable iff (!rst_n) eng_grant |-> !waiting && !loading && !streaming && advance)
  else $error("hdq_rates: grant while a packet is still streaming");

  a_counter_read_answered :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_req.valid |-> ##2 cnt_rsp.valid)
  else $error("hdq_rates: counter read not answered in two cycles");

  // Carry flags against the counters they stand for
  low_flags_t [NUM_CHANNELS-1:0][ChannelFields-1:0] low_flags_expected;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      counter_t [ChannelFields-1:0] words;
      words = group_words(counters[channel]);
      for (int field = 0; field < ChannelFields; field++) begin
        low_flags_expected[channel][field] = low_flags_of(words[field][LowWidth-1:LookAheadBits]);
      end
    end
  end

  a_low_flags :
  assert property (@(posedge clk) disable iff (!rst_n) low_flags == low_flags_expected)
  else $error("hdq_rates: carry flags of the low halves out of step with the counters");

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_resident_assert
    a_resident :
    assert property (@(posedge clk) disable iff (!rst_n)
        counters[channel].resident ==
        counters[channel].flux - counters[channel].lost - counters[channel].sent)
    else $error("hdq_rates: RESIDENT of channel %0d left FLUX - LOST - SENT", channel);
  end
`endif

endmodule
