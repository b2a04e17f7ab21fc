// Downlink scheduler: admits reports into the event buffer and sends packets on the stream.
// Admitted events wait in per-lane staging FIFOs for an enqueue slot. Up to three events are
// dequeued ahead, round robin over the channels with resident events, so event packets run
// back to back. At each packet boundary a time packet goes first, then a pending engineering
// packet, then a spectrum packet, a waveform packet and an event, each of the last three only
// once its own credit counter holds every word of the packet.
module hdq_sched
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES = BUFFER_ENTRIES,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    parameter type enq_req_t = hdq_enq_req_t,
    parameter type deq_req_t = hdq_deq_req_t,
    parameter type deq_rsp_t = hdq_deq_rsp_t,
    localparam int unsigned CountWidth = $clog2(ENTRIES) + 1
) (
    input logic                                clk,
    input logic                                rst_n,
    input hdq_cfg_t                            cfg,
    input logic        [INSTANCE_ID_WIDTH-1:0] instance_id,
    input logic                                flush,
    input hdq_report_t [        NUM_LANES-1:0] report,

    output hdq_count_inc_t [CHANNELS-1:0] count_inc,

    // Event buffer
    output enq_req_t                                  enq_req,
    input  logic                                      enq_ready,
    output deq_req_t                                  deq_req,
    input  logic                                      deq_ready,
    input  deq_rsp_t                                  deq_rsp,
    output logic                                      buffer_flush,
    input  logic                                      buffer_ready,
    input  logic     [CountWidth-1:0]                 free_count,
    input  logic     [  CHANNELS-1:0][CountWidth-1:0] list_count,
    input  logic                                      list_reset,

    // Priority packets
    input  hdq_word_t time_word,
    output logic      time_ready,
    input  logic      eng_pending,
    output logic      eng_grant,
    input  hdq_word_t eng_word,
    output logic      eng_ready,
    input  hdq_word_t spec_word,
    output logic      spec_ready,
    output logic      spec_sent,
    input  hdq_wave_word_t wave_word,
    output logic           wave_ready,
    output logic           wave_sent,

    output logic idle,
    output logic flush_busy,

    // AXI4-Stream
    output logic [STREAM_WIDTH-1:0] tdata,
    output logic                    tvalid,
    input  logic                    tready,
    output logic                    tlast
);

  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned ChannelWidth = $clog2(CHANNELS);
  localparam int unsigned LaneWidth = $clog2(Lanes);
  // A channel's opens are at least NORMAL_DEADTIME (16 samples) apart and its reports leave
  // in open order, so any three of its reports span more than 64 cycles. A lane then brings
  // at most 8 reports in any 64 cycles, and round robin gives a waiting lane one enqueue slot
  // in 8 cycles, which bounds a lane's backlog near 10. We take 16.
  localparam int unsigned StageDepth = 16;

  // Two cycles of dequeue latency plus the event being taken keep two-word packets back to back
  localparam int unsigned AheadDepth = 3;
  localparam int unsigned AheadCountWidth = $clog2(AheadDepth + 1);
  localparam int unsigned BudgetWidth = $bits(cfg.sys.link_budget);
  localparam int unsigned HeaderTypeBit = 31;
  localparam int unsigned InstanceLsb = 29;

  // Credit counters
  localparam int unsigned Counters = 3;
  localparam int unsigned EventCounter = 0;
  localparam int unsigned SpecCounter = 1;
  localparam int unsigned WaveCounter = 2;

  typedef enum logic [2:0] {
    SEND_NONE,
    SEND_TIME,
    SEND_ENG,
    SEND_SPEC,
    SEND_WAVE,
    SEND_EVENT
  } send_e;

  // Flush and list reset
  logic purge;
  logic busy;
  logic empty;

  // Admission and staging
  logic [Lanes-1:0] admit;
  hdq_event_t [Lanes-1:0] admit_event;
  logic [CHANNELS-1:0][CountWidth-1:0] resident;
  hdq_event_t [Lanes-1:0] stage_head;
  logic [Lanes-1:0] stage_empty;
  logic [Lanes-1:0] stage_full;
  logic [Lanes-1:0] stage_pop;
  logic [Lanes-1:0] stage_push;
  hdq_event_t [Lanes-1:0] stage_item;
  logic [Lanes-1:0][$clog2(StageDepth + 1)-1:0] stage_level;
  logic [LaneWidth-1:0] last_lane;
  logic [LaneWidth-1:0] enq_lane;
  logic enq_any;
  logic enq_fire;

  // Dequeue ahead
  logic [CHANNELS-1:0] list_nonempty;
  logic [CHANNELS-1:0] next_nonempty;
  logic pick_valid;
  logic [ChannelWidth-1:0] pick;
  logic deq_fire;
  logic [AheadCountWidth-1:0] outstanding;
  logic ahead_push;
  logic ahead_pop;
  hdq_event_t ahead_head;
  logic ahead_empty;
  logic ahead_full;
  logic [AheadCountWidth-1:0] ahead_count;
  logic data_loss;

  // Budget
  logic settings_take;
  logic [Counters-1:0][BudgetWidth-1:0] budget_setting;
  logic [Counters-1:0][BudgetWidth-1:0] burst_setting;
  logic [Counters-1:0][BudgetWidth-1:0] need;
  logic [Counters-1:0] take;
  logic [Counters-1:0] pay;
  logic [Counters-1:0] credit_gain;
  logic [Counters-1:0][BudgetWidth-1:0] credits;
  logic [Counters-1:0][BudgetWidth-1:0] credit_cap;

  // Serializer
  send_e packet;
  send_e out_source;
  logic out_event;
  logic out_spec;
  logic out_wave;
  logic [ChannelWidth-1:0] event_channel;
  logic [STREAM_WIDTH-1:0] event_low;
  logic event_active;
  logic handshake;
  logic can_load;
  logic boundary;
  logic stream_quiet;
  logic eng_header;
  logic sent_valid;
  logic load_time;
  logic load_eng;
  logic load_spec_head;
  logic load_spec;
  logic load_wave_head;
  logic load_wave;
  logic load_event_high;
  logic load_event_low;
  logic start_eng;

  assign purge = flush || list_reset;
  assign buffer_flush = flush;

  // Admission
  hdq_sched_admit #(
      .ENTRIES (ENTRIES),
      .CHANNELS(CHANNELS)
  ) u_admit (
      .clk           (clk),
      .rst_n         (rst_n),
      .min_reserve   (cfg.sys.min_reserve),
      .share         (cfg.sys.share),
      .ramp          (cfg.sys.ramp),
      .lfsr_seed     (cfg.sys.lfsr_seed),
      .report        (report),
      .buffer_ready  (buffer_ready),
      .purge         (purge),
      .sent_valid    (sent_valid),
      .sent_channel  (event_channel),
      .drop_valid    (data_loss),
      .drop_channel  (ChannelWidth'(deq_rsp.channel)),
      .stream_valid  (event_active),
      .stream_channel(event_channel),
      .admit         (admit),
      .admit_event   (admit_event),
      .count_inc     (count_inc),
      .busy          (busy),
      .empty         (empty),
      .resident      (resident)
  );

  // Staging, one FIFO a lane, written the cycle after the decision to keep the decision off the
  // FIFO's write enables
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_push <= '0;
    end else begin
      stage_push <= admit & ~{Lanes{purge}};
    end
  end

  // The item register loads every cycle, because stage_push already says which items count and
  // an enable would put the decision on 256 flops
  always_ff @(posedge clk) begin
    stage_item <= admit_event;
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_stage
    hdq_sched_fifo #(
        .DEPTH (StageDepth),
        .item_t(hdq_event_t)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (purge),
        .push     (stage_push[lane]),
        .push_item(stage_item[lane]),
        .pop      (stage_pop[lane]),
        .head     (stage_head[lane]),
        .empty    (stage_empty[lane]),
        .full     (stage_full[lane]),
        .count    (stage_level[lane])
    );
  end

  // Enqueue, round robin over the lanes
  always_comb begin
    enq_any  = 1'b0;
    enq_lane = '0;
    for (int step = Lanes; step >= 1; step--) begin
      logic [LaneWidth-1:0] lane;
      lane = LaneWidth'(32'(last_lane) + step);
      if (!stage_empty[lane]) begin
        enq_any  = 1'b1;
        enq_lane = lane;
      end
    end
  end

  always_comb begin
    enq_req            = '0;
    enq_req.valid      = enq_any && !purge;
    enq_req.channel    = stage_head[enq_lane].channel;
    enq_req.event_data = stage_head[enq_lane];
  end

  assign enq_fire = enq_req.valid && enq_ready;

  always_comb begin
    stage_pop = '0;
    stage_pop[enq_lane] = enq_fire;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_lane <= LaneWidth'(Lanes - 1);
    end else if (enq_fire) begin
      last_lane <= enq_lane;
    end
  end

  // Dequeue ahead of the stream. The poll registers its choice, so it is made from the lists
  // as they will stand next cycle: this cycle's dequeue can empty a list and this cycle's
  // enqueue fills one. After a flush or a list reset the prediction can name an emptied list,
  // but purge or busy holds the request low in that cycle.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      list_nonempty[channel] = list_count[channel] != '0;
    end
    next_nonempty = list_nonempty;
    if (deq_fire && list_count[pick] == CountWidth'(1)) begin
      next_nonempty[pick] = 1'b0;
    end
    if (enq_fire) begin
      next_nonempty[ChannelWidth'(enq_req.channel)] = 1'b1;
    end
  end

  hdq_sched_poll #(
      .CHANNELS(CHANNELS)
  ) u_poll (
      .clk       (clk),
      .rst_n     (rst_n),
      .request   (next_nonempty),
      .grant     (deq_fire),
      .pick_valid(pick_valid),
      .pick      (pick)
  );

  always_comb begin
    deq_req = '0;
    deq_req.valid = pick_valid && !purge && !busy && 32'(outstanding) < AheadDepth;
    deq_req.channel = CHANNEL_WIDTH'(pick);
  end

  assign deq_fire   = deq_req.valid && deq_ready;
  assign data_loss  = deq_rsp.valid && deq_rsp.uncorrectable && !purge;
  assign ahead_push = deq_rsp.valid && !deq_rsp.uncorrectable && !purge;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else if (purge) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + AheadCountWidth'(deq_fire) - AheadCountWidth'(ahead_pop) -
          AheadCountWidth'(data_loss);
    end
  end

  hdq_sched_fifo #(
      .DEPTH (AheadDepth),
      .item_t(hdq_event_t)
  ) u_ahead (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (purge),
      .push     (ahead_push),
      .push_item(deq_rsp.event_data),
      .pop      (ahead_pop),
      .head     (ahead_head),
      .empty    (ahead_empty),
      .full     (ahead_full),
      .count    (ahead_count)
  );

  // Credit counters, settings taken between packets. Each packet takes all of its credits in
  // the cycle it is loaded, so a started packet never waits on the budget.
  assign settings_take = boundary && (!tvalid || (tready && tlast));

  assign budget_setting[EventCounter] = cfg.sys.link_budget;
  assign burst_setting[EventCounter] = cfg.sys.budget_burst;
  assign budget_setting[SpecCounter] = cfg.sys.spec.budget;
  assign burst_setting[SpecCounter] = cfg.sys.spec.burst;
  assign budget_setting[WaveCounter] = cfg.sys.snap.budget;
  assign burst_setting[WaveCounter] = cfg.sys.snap.burst;
  assign need[EventCounter] = BudgetWidth'(EVENT_PACKET_WORDS);
  assign need[SpecCounter] = BudgetWidth'(SPEC_PACKET_WORDS);
  assign need[WaveCounter] = BudgetWidth'(wave_word.words);
  assign take[EventCounter] = load_event_high;
  assign take[SpecCounter] = load_spec_head;
  assign take[WaveCounter] = load_wave_head;

  // A waveform packet's length varies, so its counter is paid the word count that the
  // header carries beside it
  for (genvar counter = 0; counter < Counters; counter++) begin : g_credit
    localparam int unsigned MaxWords =
        counter == EventCounter ? EVENT_PACKET_WORDS :
        counter == SpecCounter ? SPEC_PACKET_WORDS : WAVE_PACKET_WORDS_MAX;
    localparam logic [BudgetWidth-1:0] BudgetReset =
        counter == EventCounter ? SYS_CFG_RESET.link_budget :
        counter == SpecCounter ? SYS_CFG_RESET.spec.budget : SYS_CFG_RESET.snap.budget;
    localparam logic [BudgetWidth-1:0] BurstReset =
        counter == EventCounter ? SYS_CFG_RESET.budget_burst :
        counter == SpecCounter ? SYS_CFG_RESET.spec.burst : SYS_CFG_RESET.snap.burst;

    hdq_sched_credit #(
        .WIDTH       (BudgetWidth),
        .MAX_WORDS   (MaxWords),
        .BUDGET_RESET(BudgetReset),
        .BURST_RESET (BurstReset),
        .WINDOW      (CYCLES_PER_WINDOW)
    ) u_credit (
        .clk           (clk),
        .rst_n         (rst_n),
        .settings_take (settings_take),
        .budget_setting(budget_setting[counter]),
        .burst_setting (burst_setting[counter]),
        .need          (need[counter]),
        .take          (take[counter]),
        .pay           (pay[counter]),
        .credits       (credits[counter]),
        .cap           (credit_cap[counter]),
        .gain          (credit_gain[counter])
    );
  end

  // Serializer
  assign handshake = tvalid && tready;
  assign can_load = !tvalid || tready;
  assign boundary = packet == SEND_NONE;
  assign out_event = out_source == SEND_EVENT;
  assign out_spec = out_source == SEND_SPEC;
  assign out_wave = out_source == SEND_WAVE;
  assign sent_valid = handshake && tlast && out_event;
  assign spec_sent = handshake && tlast && out_spec;
  assign wave_sent = handshake && tlast && out_wave;

  // A spectrum or waveform packet that cannot pay yet lets the sources below it go ahead
  assign load_time = can_load && time_word.valid && (packet == SEND_TIME || boundary);
  assign start_eng = boundary && !time_word.valid && eng_pending && stream_quiet && !tvalid;
  assign load_eng = can_load && eng_word.valid && packet == SEND_ENG;
  assign load_spec_head = can_load && boundary && !time_word.valid && !eng_pending &&
      spec_word.valid && pay[SpecCounter];
  assign load_spec = load_spec_head || (can_load && spec_word.valid && packet == SEND_SPEC);
  assign load_wave_head = can_load && boundary && !time_word.valid && !eng_pending &&
      !load_spec_head && wave_word.valid && pay[WaveCounter];
  assign load_wave = load_wave_head || (can_load && wave_word.valid && packet == SEND_WAVE);
  assign load_event_high = can_load && boundary && !time_word.valid && !eng_pending &&
      !load_spec_head && !load_wave_head && !ahead_empty && pay[EventCounter] && !purge;
  assign load_event_low = can_load && packet == SEND_EVENT;

  assign time_ready = load_time;
  assign eng_ready = load_eng;
  assign eng_grant = start_eng;
  assign spec_ready = load_spec;
  assign wave_ready = load_wave;
  assign ahead_pop = load_event_high;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet        <= SEND_NONE;
      tvalid        <= 1'b0;
      tdata         <= '0;
      tlast         <= 1'b0;
      out_source    <= SEND_NONE;
      event_active  <= 1'b0;
      event_channel <= '0;
      event_low     <= '0;
      eng_header    <= 1'b0;
      stream_quiet  <= 1'b0;
    end else begin
      stream_quiet <= !tvalid;
      if (sent_valid) begin
        event_active <= 1'b0;
      end

      if (load_time) begin
        tvalid     <= 1'b1;
        tdata      <= time_word.data;
        tlast      <= time_word.last;
        out_source <= SEND_TIME;
        packet     <= time_word.last ? SEND_NONE : SEND_TIME;
        if (boundary) begin
          tdata[InstanceLsb+:INSTANCE_ID_WIDTH] <= instance_id;
        end
      end else if (start_eng) begin
        packet     <= SEND_ENG;
        eng_header <= 1'b1;
      end else if (load_eng) begin
        tvalid     <= 1'b1;
        tdata      <= eng_word.data;
        tlast      <= eng_word.last;
        out_source <= SEND_ENG;
        eng_header <= 1'b0;
        packet     <= eng_word.last ? SEND_NONE : SEND_ENG;
        if (eng_header) begin
          tdata[InstanceLsb+:INSTANCE_ID_WIDTH] <= instance_id;
        end
      end else if (load_spec) begin
        tvalid     <= 1'b1;
        tdata      <= spec_word.data;
        tlast      <= spec_word.last;
        out_source <= SEND_SPEC;
        packet     <= spec_word.last ? SEND_NONE : SEND_SPEC;
        if (load_spec_head) begin
          tdata[InstanceLsb+:INSTANCE_ID_WIDTH] <= instance_id;
        end
      end else if (load_wave) begin
        tvalid     <= 1'b1;
        tdata      <= wave_word.data;
        tlast      <= wave_word.last;
        out_source <= SEND_WAVE;
        packet     <= wave_word.last ? SEND_NONE : SEND_WAVE;
        if (load_wave_head) begin
          tdata[InstanceLsb+:INSTANCE_ID_WIDTH] <= instance_id;
        end
      end else if (load_event_high) begin
        tvalid                                <= 1'b1;
        tdata                                 <= ahead_head[EVENT_WIDTH-1-:STREAM_WIDTH];
        tdata[HeaderTypeBit]                  <= 1'b1;
        tdata[InstanceLsb+:INSTANCE_ID_WIDTH] <= instance_id;
        tlast                                 <= 1'b0;
        out_source                            <= SEND_EVENT;
        packet                                <= SEND_EVENT;
        event_active                          <= 1'b1;
        event_channel                         <= ChannelWidth'(ahead_head.channel);
        event_low                             <= ahead_head[STREAM_WIDTH-1:0];
      end else if (load_event_low) begin
        tvalid     <= 1'b1;
        tdata      <= event_low;
        tlast      <= 1'b1;
        out_source <= SEND_EVENT;
        packet     <= SEND_NONE;
      end else if (handshake) begin
        tvalid <= 1'b0;
      end
    end
  end

  always_comb begin
    idle = empty;
    for (int lane = 0; lane < Lanes; lane++) begin
      idle &= !report[lane].valid;
    end
  end

  assign flush_busy = busy || buffer_flush;

  // Settings of other units, and levels that only the assertions read
  logic unused;
  assign unused = ^{
    cfg.ch,
    cfg.sys.cpd_mask,
    cfg.sys.veto_discard,
    cfg.sys.pair_window,
    cfg.sys.pairs,
    cfg.sys.eng_period_ms,
    cfg.sys.spec.enable,
    cfg.sys.spec.period_ms,
    cfg.sys.spec.mask,
    cfg.sys.spec.bin_map,
    cfg.sys.snap.mode,
    cfg.sys.snap.tap,
    cfg.sys.snap.burst_source,
    cfg.sys.snap.trig_mask,
    cfg.sys.snap.prescale,
    cfg.sys.snap.pre,
    cfg.sys.snap.length,
    cfg.sys.snap.capture,
    credit_gain,
    credits,
    credit_cap,
    stage_level,
    stage_full,
    ahead_count,
    free_count,
    resident,
    ahead_full
  };

`ifndef SYNTHESIS
  a_tvalid_holds :
  assert property (@(posedge clk) disable iff (!rst_n) tvalid && !tready |=> tvalid && $stable(
      tdata
  ) && $stable(
      tlast
  ))
  else $error("hdq_sched: tvalid or tdata changed before the handshake");
  a_spec_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n) packet == SEND_SPEC |-> spec_word.valid)
  else $error("hdq_sched: spectrum word missing inside a spectrum packet");
  a_wave_word_ready :
  assert property (@(posedge clk) disable iff (!rst_n) packet == SEND_WAVE |-> wave_word.valid)
  else $error("hdq_sched: waveform word missing inside a waveform packet");

  // A started waveform packet goes out at one word a cycle while tready is high, and ends
  // on the word count that its header was paid for
  logic [WAVE_WORDS_WIDTH-1:0] wave_paid;
  logic [WAVE_WORDS_WIDTH-1:0] wave_left;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wave_paid <= '0;
      wave_left <= '0;
    end else if (load_wave_head) begin
      wave_paid <= wave_word.words;
      wave_left <= wave_word.words - 1'b1;
    end else if (load_wave) begin
      wave_left <= wave_left - 1'b1;
    end
  end

  a_wave_runs :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_wave && handshake && !tlast |=> tvalid && out_wave)
  else $error("hdq_sched: waveform packet paused on the stream");
  a_wave_length_paid :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_wave && tvalid |-> tlast == (wave_left == '0))
  else $error("hdq_sched: waveform packet did not end on the %0d words it was paid for",
              wave_paid);
  a_wave_words_steady :
  assert property (@(posedge clk) disable iff (!rst_n)
      packet == SEND_WAVE |-> wave_word.words == wave_paid)
  else $error("hdq_sched: waveform word count changed inside its packet");

  // Every word of a packet comes from the source of its first word
  send_e packet_source;
  logic  inside_packet;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      packet_source <= SEND_NONE;
      inside_packet <= 1'b0;
    end else if (handshake) begin
      inside_packet <= !tlast;
      if (!inside_packet) begin
        packet_source <= out_source;
      end
    end
  end

  a_no_interleave :
  assert property (@(posedge clk) disable iff (!rst_n)
      inside_packet && tvalid |-> out_source == packet_source)
  else $error("hdq_sched: a %s word inside a %s packet", out_source.name(), packet_source.name());
  a_stage_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) (stage_push & stage_full & ~stage_pop) == '0)
  else $error("hdq_sched: staging FIFO overflow");
  a_ahead_room :
  assert property (@(posedge clk) disable iff (!rst_n) ahead_count <= outstanding)
  else $error("hdq_sched: more events dequeued ahead than room for them");
  a_deq_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) deq_req.valid |-> list_nonempty[pick])
  else $error("hdq_sched: dequeue request for an empty list");

  // The registered poll is exact whenever a dequeue can be requested
  logic [CHANNELS-1:0] predicted_nonempty;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      predicted_nonempty <= '0;
    end else begin
      predicted_nonempty <= next_nonempty;
    end
  end

  a_lists_predicted :
  assert property (@(posedge clk) disable iff (!rst_n)
      !purge && !busy |-> predicted_nonempty == list_nonempty)
  else $error("hdq_sched: lists %b, predicted %b", list_nonempty, predicted_nonempty);

  logic lists_within;
  logic [31:0] listed_total;
  always_comb begin
    lists_within = 1'b1;
    listed_total = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      lists_within &= list_count[channel] <= resident[channel];
      listed_total += 32'(list_count[channel]);
    end
  end

  a_lists_within_resident :
  assert property (@(posedge clk) disable iff (!rst_n) !busy && buffer_ready |-> lists_within)
  else $error("hdq_sched: a buffer list is longer than its channel's resident count");
  a_buffer_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      buffer_ready |-> 32'(free_count) + listed_total == ENTRIES)
  else $error("hdq_sched: buffer free count and lists disagree");
  a_no_rsp_when_busy :
  assert property (@(posedge clk) disable iff (!rst_n) busy && !purge |-> !deq_rsp.valid)
  else $error("hdq_sched: dequeue response during a flush");
  a_grant_at_boundary :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_grant |-> !tvalid && !event_active && packet == SEND_NONE)
  else $error("hdq_sched: engineering grant inside a packet");

  // An event header on the stream owes the low word of the same event next
  logic                    low_owed;
  logic [STREAM_WIDTH-1:0] owed_low;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      low_owed <= 1'b0;
      owed_low <= '0;
    end else begin
      if (load_event_high) begin
        owed_low <= ahead_head[STREAM_WIDTH-1:0];
      end
      if (handshake && out_event && !tlast) begin
        low_owed <= 1'b1;
      end else if (handshake) begin
        low_owed <= 1'b0;
      end
    end
  end

  a_event_low_follows :
  assert property (@(posedge clk) disable iff (!rst_n)
      low_owed && tvalid |-> out_event && tlast && tdata == owed_low)
  else $error("hdq_sched: event header not followed by its own low word");
`endif

endmodule
