// Unit testbench of the scheduler with the event buffer behind it. An admission model
// written from the specification predicts every drop, a credit model predicts the three budget
// counters, and a stream monitor checks packet order, priority, instance ID, budget and fairness.
module tb;
  import hdq_pkg::*;

  localparam int unsigned Entries = BUFFER_ENTRIES;
  localparam int unsigned Channels = NUM_CHANNELS;
  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned CountWidth = $clog2(Entries) + 1;
  localparam logic [1:0] InstanceId = 2'd2;
  localparam int unsigned EngWords = 24;
  localparam int unsigned SpecWords = SPEC_PACKET_WORDS;
  localparam int unsigned EventWords = EVENT_PACKET_WORDS;
  // A waveform packet is its four head words, one to 512 sample words and the status word
  localparam int unsigned WaveWordsMin = 6;
  localparam int unsigned WaveWordsMax = 517;
  localparam int unsigned Counters = 3;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #5 clk = !clk;

  hdq_cfg_t cfg;
  hdq_cfg_t cfg_dut;
  logic flush;
  hdq_report_t [Lanes-1:0] report;
  hdq_count_inc_t [Channels-1:0] count_inc;
  hdq_enq_req_t enq_req;
  hdq_deq_req_t deq_req;
  hdq_deq_rsp_t deq_rsp;
  logic enq_ready;
  logic deq_ready;
  logic buffer_flush;
  logic buffer_ready;
  logic [CountWidth-1:0] free_count;
  logic [Channels-1:0][CountWidth-1:0] list_count;
  logic list_reset;
  logic [SINGLE_ERROR_WIDTH-1:0] single_errors;
  logic double_error;
  hdq_word_t time_word;
  logic time_ready;
  logic eng_pending;
  logic eng_grant;
  hdq_word_t eng_word;
  logic eng_ready;
  hdq_word_t spec_word;
  logic spec_ready;
  logic spec_sent;
  hdq_wave_word_t wave_word;
  logic wave_ready;
  logic wave_sent;
  logic idle;
  logic [STREAM_WIDTH-1:0] tdata;
  logic tvalid;
  logic tready;
  logic tlast;

  hdq_evbuf #(
      .ENTRIES  (Entries),
      .CHANNELS (Channels),
      .enq_req_t(hdq_enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(hdq_deq_rsp_t)
  ) u_evbuf (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .deq_req      (deq_req),
      .deq_ready    (deq_ready),
      .deq_rsp      (deq_rsp),
      .flush        (buffer_flush),
      .ready        (buffer_ready),
      .free_count   (free_count),
      .list_count   (list_count),
      .list_reset   (list_reset),
      .single_errors(single_errors),
      .double_error (double_error)
  );

  hdq_sched #(
      .ENTRIES  (Entries),
      .CHANNELS (Channels),
      .enq_req_t(hdq_enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(hdq_deq_rsp_t)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg_dut),
      .instance_id (InstanceId),
      .flush       (flush),
      .report      (report),
      .count_inc   (count_inc),
      .enq_req     (enq_req),
      .enq_ready   (enq_ready),
      .deq_req     (deq_req),
      .deq_ready   (deq_ready),
      .deq_rsp     (deq_rsp),
      .buffer_flush(buffer_flush),
      .buffer_ready(buffer_ready),
      .free_count  (free_count),
      .list_count  (list_count),
      .list_reset  (list_reset),
      .time_word   (time_word),
      .time_ready  (time_ready),
      .eng_pending (eng_pending),
      .eng_grant   (eng_grant),
      .eng_word    (eng_word),
      .eng_ready   (eng_ready),
      .spec_word   (spec_word),
      .spec_ready  (spec_ready),
      .spec_sent   (spec_sent),
      .wave_word   (wave_word),
      .wave_ready  (wave_ready),
      .wave_sent   (wave_sent),
      .idle        (idle),
      .tdata       (tdata),
      .tvalid      (tvalid),
      .tready      (tready),
      .tlast       (tlast)
  );

  // Settings reach the scheduler on the falling edge, so the models read them race-free
  always @(negedge clk) cfg_dut <= cfg;

  int errors = 0;
  int cycle = 0;

  // Stimulus controls
  int report_percent = 0;
  int min_gap = 64;
  int heavy_channel = -1;
  int only_channel = -1;
  int ready_percent = 100;
  int time_percent = 0;
  int eng_period = 0;
  int spec_period = 0;
  int wave_period = 0;

  // Model of admission, from the specification
  int model_resident[Channels];
  logic [15:0] model_lfsr[Channels];
  logic [15:0] model_seed;
  hdq_sys_cfg_t cfg_before;
  hdq_report_t [Lanes-1:0] report_before;
  logic [63:0] model_queue[Channels][$];
  int expect_flux[Channels];
  int expect_lost[Channels];
  int expect_sent[Channels];
  bit checking = 1'b1;
  int decisions = 0;
  int drops = 0;
  int reserve_admits = 0;
  int data_drops = 0;
  int list_resets = 0;
  logic [63:0] poisoned_image;

  // Counters kept from count_inc, as the rates unit would
  int flux[Channels];
  int lost[Channels];
  int sent[Channels];
  int last_report[Channels];
  int serial = 0;

  // Stream monitor
  logic [31:0] priority_words[$];
  bit expect_header = 1'b1;
  bit header_seen = 1'b0;
  bit in_event = 1'b0;
  logic [31:0] event_high;
  int event_words = 0;
  int packets_sent[Channels];
  int time_packets = 0;
  int eng_packets = 0;
  bit time_before = 1'b0;
  bit eng_before = 1'b0;
  int idle_stream = 0;
  int bubbles = 0;

  // Priority sources
  logic [31:0] time_source[$];
  bit time_last_source[$];
  int eng_left = 0;
  int eng_sequence = 0;

  // Spectrum source: packets still to send and the next word of the current one
  int spec_queued = 0;
  int spec_index = 0;

  // Waveform source: packets still to send, the next word of the current one and its length,
  // and the length of the packet whose header the scheduler took last
  int wave_queued = 0;
  int wave_index = 0;
  int wave_length = 0;
  int wave_head_length = 0;
  int wave_fixed_length = 0;

  // Credit models of the three counters, 0 events, 1 spectra and 2 waveforms. A waveform
  // packet pays its own length.
  int credit_words[Counters] = '{EventWords, SpecWords, WaveWordsMax};
  int cap_floor[Counters] = '{EventWords, SpecWords, WaveWordsMax};
  int model_credits[Counters];
  int model_accumulator[Counters];
  int model_budget[Counters];
  int model_cap[Counters];
  bit model_cross[Counters];
  bit open_packet = 1'b0;
  bit spec_payable_before = 1'b0;
  bit wave_payable_before = 1'b0;

  // Waveform monitor
  bit in_wave = 1'b0;
  int wave_packet_words = 0;
  int wave_packets = 0;
  int wave_sent_pulses = 0;
  int wave_words_sent = 0;
  int wave_full_packets = 0;
  int wave_short_packets = 0;
  int spec_over_wave = 0;

  // Spectrum monitor
  bit in_spec = 1'b0;
  int spec_packet_words = 0;
  int spec_packets = 0;
  int spec_sent_pulses = 0;
  int spec_words_sent = 0;
  bit word_owed = 1'b0;

  function automatic logic [15:0] lfsr_next(logic [15:0] state);
    return state[0] ? ((state >> 1) ^ 16'hB400) : (state >> 1);
  endfunction

  function automatic void model_reseed(logic [15:0] seed);
    for (int channel = 0; channel < Channels; channel++) begin
      logic [15:0] value;
      value = seed ^ (16'h1111 * 16'(channel));
      model_lfsr[channel] = (value == 16'h0) ? 16'h0001 : value;
    end
    model_seed = seed;
  endfunction

  // Budget and cap of each counter as a packet boundary takes them
  function automatic void model_settings(hdq_sys_cfg_t settings);
    model_budget[0] = int'(settings.link_budget);
    model_cap[0] = int'(settings.budget_burst);
    model_budget[1] = int'(settings.spec.budget);
    model_cap[1] = int'(settings.spec.burst);
    model_budget[2] = int'(settings.snap.budget);
    model_cap[2] = int'(settings.snap.burst);
    for (int counter = 0; counter < Counters; counter++) begin
      if (model_cap[counter] < cap_floor[counter]) model_cap[counter] = cap_floor[counter];
    end
  endfunction

  // Credits the scheduler can spend in this cycle: a gain waits a cycle, a lowered cap clamps
  function automatic int dut_credits(int counter);
    int held;
    int cap;
    cap  = int'(u_dut.credit_cap[counter]);
    held = int'(u_dut.credits[counter]);
    if (held > cap) held = cap;
    held += int'(u_dut.credit_gain[counter]);
    return held > cap ? cap : held;
  endfunction

  function automatic void model_reset();
    for (int channel = 0; channel < Channels; channel++) begin
      model_resident[channel] = 0;
      model_queue[channel].delete();
      flux[channel] = 0;
      lost[channel] = 0;
      sent[channel] = 0;
      expect_flux[channel] = 0;
      expect_lost[channel] = 0;
      expect_sent[channel] = 0;
      last_report[channel] = -1000;
    end
    model_reseed(SYS_CFG_RESET.lfsr_seed);
    cfg_before = SYS_CFG_RESET;
    report_before = '0;
    priority_words.delete();
    expect_header = 1'b1;
    header_seen = 1'b0;
    in_event = 1'b0;
    time_source.delete();
    time_last_source.delete();
    eng_left = 0;
    spec_queued = 0;
    spec_index = 0;
    in_spec = 1'b0;
    spec_packet_words = 0;
    word_owed = 1'b0;
    open_packet = 1'b0;
    spec_payable_before = 1'b0;
    wave_payable_before = 1'b0;
    wave_queued = 0;
    wave_index = 0;
    wave_head_length = 0;
    in_wave = 1'b0;
    wave_packet_words = 0;
    for (int counter = 0; counter < Counters; counter++) begin
      model_credits[counter] = 0;
      model_accumulator[counter] = 0;
      model_cross[counter] = 1'b0;
    end
    model_settings(SYS_CFG_RESET);
  endfunction

  // One report through the admission rule, lanes in order
  function automatic bit model_admit(hdq_event_t event_data, bit open);
    int channel;
    int free;
    int unmet;
    int excess;
    int limit;
    logic [7:0] draw;
    channel = int'(event_data.channel);
    model_lfsr[channel] = lfsr_next(model_lfsr[channel]);
    draw = model_lfsr[channel][7:0];
    free = Entries;
    unmet = 0;
    for (int index = 0; index < Channels; index++) begin
      free -= model_resident[index];
      if (int'(cfg_before.min_reserve) > model_resident[index]) begin
        unmet += int'(cfg_before.min_reserve) - model_resident[index];
      end
    end
    if (!open || free <= 0) return 1'b0;
    if (!(model_resident[channel] < int'(cfg_before.min_reserve) || free > unmet)) return 1'b0;
    excess = model_resident[channel] - int'(cfg_before.share);
    limit  = (excess << 8) >> cfg_before.ramp;
    if (limit > 256) limit = 256;
    if (excess > 0 && int'(draw) < limit) return 1'b0;
    if (model_resident[channel] < int'(cfg_before.min_reserve)) reserve_admits++;
    return 1'b1;
  endfunction

  function automatic logic [63:0] buffer_image(hdq_event_t event_data);
    logic [63:0] image;
    image = event_data;
    image[63:61] = 3'b000;
    return image;
  endfunction

  // Everything on the rising edge, with the values of the cycle that ends there
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_reset();
      report <= '0;
      flush <= 1'b0;
      time_word <= '0;
      eng_word <= '0;
      eng_pending <= 1'b0;
      spec_word <= '0;
      wave_word <= '0;
      tready <= 1'b0;
    end else begin
      bit open;
      bit handshake;
      bit flush_on_stream;
      int flush_channel;
      cycle++;
      handshake = tvalid && tready;

      // Counter increments of this cycle move last cycle's model
      for (int channel = 0; channel < Channels; channel++) begin
        if (checking && (count_inc[channel].flux != (expect_flux[channel] != 0) ||
                         int'(count_inc[channel].lost) != expect_lost[channel] ||
                         count_inc[channel].sent != (expect_sent[channel] != 0))) begin
          $error("cycle %0d channel %0d: increments flux %0b lost %0d sent %0b, model %0d %0d %0d",
                 cycle, channel, count_inc[channel].flux, count_inc[channel].lost,
                 count_inc[channel].sent, expect_flux[channel], expect_lost[channel],
                 expect_sent[channel]);
          errors++;
        end
        flux[channel] += int'(count_inc[channel].flux);
        lost[channel] += int'(count_inc[channel].lost);
        sent[channel] += int'(count_inc[channel].sent);
        expect_flux[channel] = 0;
        expect_lost[channel] = 0;
        expect_sent[channel] = 0;
        if (checking && flux[channel] - lost[channel] - sent[channel] !=
            model_resident[channel]) begin
          $error("cycle %0d channel %0d: FLUX-LOST-SENT %0d, model resident %0d", cycle, channel,
                 flux[channel] - lost[channel] - sent[channel], model_resident[channel]);
          errors++;
        end
      end

      // Decisions of this cycle on last cycle's reports, with last cycle's settings
      open = buffer_ready && !u_dut.u_admit.busy && !flush && !list_reset;
      if (model_seed != cfg_before.lfsr_seed) model_reseed(cfg_before.lfsr_seed);
      for (int lane = 0; lane < Lanes; lane++) begin
        if (report_before[lane].valid) begin
          int channel;
          bit admitted;
          channel  = int'(report_before[lane].event_data.channel);
          admitted = model_admit(report_before[lane].event_data, open);
          decisions++;
          expect_flux[channel] = 1;
          if (admitted) begin
            model_resident[channel]++;
            model_queue[channel].push_back(buffer_image(report_before[lane].event_data));
          end else begin
            expect_lost[channel] = 1;
            if (open) drops++;
          end
        end
      end
      report_before = report;
      cfg_before = cfg_dut.sys;

      // Event packet still on the stream after this cycle
      flush_on_stream = 1'b0;
      flush_channel = -1;
      if (!expect_header && in_event) begin
        flush_on_stream = !(handshake && tlast);
        flush_channel   = int'(event_high[28:25]);
      end else if (expect_header && tvalid && tdata[31]) begin
        flush_on_stream = 1'b1;
        flush_channel   = int'(tdata[28:25]);
      end

      // An uncorrectable data word drops its event into LOST
      if (deq_rsp.valid && deq_rsp.uncorrectable && !flush && !list_reset) begin
        int channel;
        channel = int'(deq_rsp.channel);
        data_drops++;
        model_resident[channel]--;
        expect_lost[channel] += 1;
        for (int index = 0; index < model_queue[channel].size(); index++) begin
          if (model_queue[channel][index] == poisoned_image) begin
            model_queue[channel].delete(index);
            break;
          end
        end
      end

      // Credit model. A packet first presented in this cycle was paid in the cycle before,
      // from credits earned up to the cycle before that.
      begin
        int paid;
        paid = -1;
        if (tvalid && expect_header && !header_seen) begin
          if (tdata[31]) paid = 0;
          else if (tdata[28:26] == PACKET_SPEC) paid = 1;
          else if (tdata[28:26] == PACKET_WAVE) paid = 2;
        end
        credit_words[2] = wave_head_length;
        for (int counter = 0; counter < Counters; counter++) begin
          if (paid == counter) begin
            if (model_credits[counter] < credit_words[counter]) begin
              $error("cycle %0d: counter %0d paid a packet with %0d credits", cycle, counter,
                     model_credits[counter]);
              errors++;
            end else begin
              model_credits[counter] -= credit_words[counter];
            end
          end
          model_credits[counter] += int'(model_cross[counter]);
          if (model_credits[counter] > model_cap[counter]) begin
            model_credits[counter] = model_cap[counter];
          end
          if (dut_credits(counter) != model_credits[counter]) begin
            $error("cycle %0d: counter %0d holds %0d credits, model %0d", cycle, counter,
                   dut_credits(counter), model_credits[counter]);
            errors++;
          end
          model_cross[counter] = model_accumulator[counter] + model_budget[counter] >=
              int'(CYCLES_PER_WINDOW);
          model_accumulator[counter] += model_budget[counter];
          if (model_cross[counter]) model_accumulator[counter] -= int'(CYCLES_PER_WINDOW);
        end
        if (tvalid ? (tlast && tready) : !open_packet) model_settings(cfg_dut.sys);
        if (eng_grant) open_packet = 1'b1;
        if (handshake) open_packet = !tlast;
      end

      // Stream monitor
      if (wave_sent) wave_sent_pulses++;
      if (wave_sent !== (handshake && tlast && (expect_header ? (!tdata[31] &&
          tdata[28:26] == PACKET_WAVE) : in_wave))) begin
        $error("cycle %0d: wave_sent %b on a handshake %b with tlast %b", cycle, wave_sent,
               handshake, tlast);
        errors++;
      end
      if (spec_sent) spec_sent_pulses++;
      if (spec_sent !== (handshake && tlast && (expect_header ? (!tdata[31] &&
          tdata[28:26] == PACKET_SPEC) : in_spec))) begin
        $error("cycle %0d: spec_sent %b on a handshake %b with tlast %b", cycle, spec_sent,
               handshake, tlast);
        errors++;
      end
      if (word_owed && !tvalid) begin
        $error("cycle %0d: budgeted packet stalled between words", cycle);
        errors++;
      end
      word_owed = handshake && !tlast && (expect_header ? (tdata[31] ||
          tdata[28:26] == PACKET_SPEC || tdata[28:26] == PACKET_WAVE) :
          (in_event || in_spec || in_wave));
      if (tvalid && expect_header && !header_seen) begin
        header_seen = 1'b1;
        if (tdata[31] && (time_before || eng_before)) begin
          $error("cycle %0d: event packet started with a time or engineering packet waiting",
                 cycle);
          errors++;
        end
        if (tdata[31] && spec_payable_before) begin
          $error("cycle %0d: event packet started ahead of a spectrum packet it could pay", cycle);
          errors++;
        end
        if (!tdata[31] && tdata[28:26] == PACKET_SPEC && wave_payable_before) spec_over_wave++;
        if (tdata[31] && wave_payable_before) begin
          $error("cycle %0d: event packet started ahead of a waveform packet it could pay", cycle);
          errors++;
        end
        if (!tdata[31] && tdata[28:26] == PACKET_WAVE && (time_before || eng_before ||
            spec_payable_before)) begin
          $error("cycle %0d: waveform packet started with a time, engineering or payable %s",
                 cycle, "spectrum packet waiting");
          errors++;
        end
        if (!tdata[31] && tdata[28:26] == PACKET_SPEC && (time_before || eng_before)) begin
          $error("cycle %0d: spectrum packet started with a time or engineering packet waiting",
                 cycle);
          errors++;
        end
        if (tdata[30:29] != InstanceId) begin
          $error("cycle %0d: header %h without the instance ID", cycle, tdata);
          errors++;
        end
      end
      if (tvalid) begin
        idle_stream = 0;
      end else begin
        idle_stream++;
      end
      if (handshake) begin
        if (expect_header) begin
          in_event   = tdata[31];
          in_spec    = !tdata[31] && tdata[28:26] == PACKET_SPEC;
          in_wave    = !tdata[31] && tdata[28:26] == PACKET_WAVE;
          event_high = tdata;
          if (!tdata[31]) begin
            logic [31:0] word;
            word = priority_words.size() != 0 ? priority_words.pop_front() : 32'hx;
            word[30:29] = InstanceId;
            if (tdata !== word) begin
              $error("cycle %0d: priority header %h, expected %h", cycle, tdata, word);
              errors++;
            end
            if (tdata[28:26] == PACKET_ENG) eng_packets++;
            else if (in_spec) spec_packet_words = 1;
            else if (in_wave) wave_packet_words = 1;
            else time_packets++;
            if (in_spec) spec_words_sent++;
            if (in_wave) wave_words_sent++;
          end else begin
            event_words++;
            if (tlast) begin
              $error("cycle %0d: event header with tlast", cycle);
              errors++;
            end
          end
        end else if (in_event) begin
          logic [63:0] image;
          int channel;
          event_words++;
          image = {event_high, tdata};
          image[63:61] = 3'b000;
          channel = int'(image[60:57]);
          if (!tlast) begin
            $error("cycle %0d: event packet longer than two words", cycle);
            errors++;
          end
          if (model_queue[channel].size() == 0 || model_queue[channel][0] != image) begin
            $error("cycle %0d: event %h on channel %0d not next in the model", cycle, image,
                   channel);
            errors++;
          end else begin
            void'(model_queue[channel].pop_front());
          end
          model_resident[channel]--;
          expect_sent[channel] = 1;
          packets_sent[channel]++;
        end else begin
          logic [31:0] word;
          word = priority_words.size() != 0 ? priority_words.pop_front() : 32'hx;
          if (tdata !== word) begin
            $error("cycle %0d: priority word %h, expected %h", cycle, tdata, word);
            errors++;
          end
          if (in_spec) begin
            spec_packet_words++;
            spec_words_sent++;
            if (tlast != (spec_packet_words == SpecWords)) begin
              $error("cycle %0d: tlast %b on word %0d of a spectrum packet", cycle, tlast,
                     spec_packet_words);
              errors++;
            end
            if (tlast) spec_packets++;
          end
          if (in_wave) begin
            wave_packet_words++;
            wave_words_sent++;
            if (tlast != (wave_packet_words == wave_head_length)) begin
              $error("cycle %0d: tlast %b on word %0d of a %0d-word waveform packet", cycle,
                     tlast, wave_packet_words, wave_head_length);
              errors++;
            end
            if (tlast) begin
              wave_packets++;
              if (wave_packet_words == WaveWordsMax) wave_full_packets++;
              if (wave_packet_words == WaveWordsMin) wave_short_packets++;
            end
          end
        end
        expect_header = tlast;
        header_seen   = 1'b0;
      end
      time_before = time_word.valid;
      eng_before = eng_pending;
      spec_payable_before = spec_word.valid && model_credits[1] >= SpecWords;
      wave_payable_before = wave_word.valid && model_credits[2] >= int'(wave_word.words);

      // A flush leaves only the packet already on the stream
      if (list_reset) list_resets++;
      if (flush || list_reset) begin
        for (int channel = 0; channel < Channels; channel++) begin
          int keep;
          keep = (flush_on_stream && channel == flush_channel) ? 1 : 0;
          model_resident[channel] = keep;
          while (model_queue[channel].size() > keep) void'(model_queue[channel].pop_back());
        end
        checking = 1'b0;
      end
      if (!checking && buffer_ready && !u_dut.u_admit.busy && !flush) begin
        checking = 1'b1;
      end

      // Time packet source
      if (time_ready) begin
        if (!time_word.valid) begin
          $error("cycle %0d: time word taken while not valid", cycle);
          errors++;
        end
        priority_words.push_back(time_word.data);
      end
      if (time_ready || !time_word.valid) begin
        if (time_source.size() == 0 && $urandom_range(0, 9999) < time_percent) begin
          int words;
          words = $urandom_range(0, 1) ? 1 : 3;
          for (int index = 0; index < words; index++) begin
            logic [31:0] word;
            word = $urandom;
            if (index == 0) begin
              word[31:29] = 3'b000;
              word[28:26] = 3'($urandom_range(0, 2));
            end
            time_source.push_back(word);
            time_last_source.push_back(index == words - 1);
          end
        end
        if (time_source.size() != 0 && $urandom_range(0, 3) != 0) begin
          time_word.valid <= 1'b1;
          time_word.data  <= time_source.pop_front();
          time_word.last  <= time_last_source.pop_front();
        end else begin
          time_word.valid <= 1'b0;
        end
      end

      // Engineering packet source
      if (eng_grant) begin
        if (!eng_pending || tvalid || eng_left != 0) begin
          $error("cycle %0d: engineering grant out of place", cycle);
          errors++;
        end
        eng_pending <= 1'b0;
        eng_left = EngWords;
      end
      if (eng_ready) begin
        priority_words.push_back(eng_word.data);
        eng_left--;
      end
      if (eng_ready || !eng_word.valid) begin
        if (eng_left != 0 && !(eng_grant) && $urandom_range(0, 3) != 0) begin
          logic [31:0] word;
          word = $urandom;
          if (eng_left == EngWords) begin
            word[31:26] = {3'b000, PACKET_ENG};
            word[15:0]  = 16'(eng_sequence++);
          end
          eng_word.valid <= 1'b1;
          eng_word.data  <= word;
          eng_word.last  <= eng_left == 1;
        end else begin
          eng_word.valid <= 1'b0;
        end
      end
      if (eng_period != 0 && cycle % eng_period == 0 && eng_left == 0 && !eng_grant) begin
        eng_pending <= 1'b1;
      end

      // Spectrum packet source, valid held from the first word taken to the last
      if (spec_ready) begin
        if (!spec_word.valid) begin
          $error("cycle %0d: spectrum word taken while not valid", cycle);
          errors++;
        end
        priority_words.push_back(spec_word.data);
        spec_index++;
        if (spec_word.last) begin
          spec_index = 0;
          spec_queued--;
        end
      end
      if (spec_ready || !spec_word.valid) begin
        if (spec_queued != 0 && (spec_index != 0 || $urandom_range(0, 3) != 0)) begin
          logic [31:0] word;
          word = $urandom;
          if (spec_index == 0) begin
            word[31:26] = {3'b000, PACKET_SPEC};
            word[25:20] = '0;
          end
          spec_word.valid <= 1'b1;
          spec_word.data  <= word;
          spec_word.last  <= spec_index == SpecWords - 1;
        end else begin
          spec_word.valid <= 1'b0;
        end
      end
      if (spec_period != 0 && cycle % spec_period == 0) spec_queued++;

      // Waveform packet source, each packet of its own length, held steady over the packet
      if (wave_ready) begin
        if (!wave_word.valid) begin
          $error("cycle %0d: waveform word taken while not valid", cycle);
          errors++;
        end
        priority_words.push_back(wave_word.data);
        if (wave_index == 0) wave_head_length = int'(wave_word.words);
        wave_index++;
        if (wave_word.last) begin
          wave_index = 0;
          wave_queued--;
        end
      end
      if (wave_ready || !wave_word.valid) begin
        if (wave_queued != 0 && (wave_index != 0 || $urandom_range(0, 3) != 0)) begin
          logic [31:0] word;
          word = $urandom;
          if (wave_index == 0) begin
            case ($urandom_range(0, 5))
              0: wave_length = WaveWordsMin;
              1: wave_length = WaveWordsMax;
              default: wave_length = $urandom_range(WaveWordsMin, WaveWordsMax);
            endcase
            if (wave_fixed_length != 0) wave_length = wave_fixed_length;
            word[31:26] = {3'b000, PACKET_WAVE};
          end
          wave_word.valid <= 1'b1;
          wave_word.data  <= word;
          wave_word.words <= WAVE_WORDS_WIDTH'(wave_length);
          wave_word.last  <= wave_index == wave_length - 1;
        end else begin
          wave_word.valid <= 1'b0;
          wave_word.words <= WAVE_WORDS_WIDTH'($urandom);
        end
      end
      if (wave_period != 0 && cycle % wave_period == 0) wave_queued++;

      // Reports, each channel at least min_gap cycles apart
      for (int lane = 0; lane < Lanes; lane++) begin
        report[lane] <= '0;
        if ($urandom_range(0, 99) < report_percent) begin
          int channel;
          channel = int'(lane) * 4 + $urandom_range(0, 3);
          if (heavy_channel >= 0 && heavy_channel / 4 == lane && $urandom_range(0, 1) == 0) begin
            channel = heavy_channel;
          end
          if (only_channel >= 0) begin
            channel = (only_channel / 4 == lane) ? only_channel : -1;
          end
          if (channel >= 0 && cycle - last_report[channel] >= ((heavy_channel == channel) ?
              min_gap / 10 : min_gap)) begin
            hdq_event_t event_data;
            event_data = hdq_event_t'({$urandom, $urandom});
            event_data.channel = CHANNEL_WIDTH'(channel);
            event_data.event_class = event_class_e'($urandom_range(0, 2));
            event_data.ptime = HALF_TIME_WIDTH'(serial++);
            report[lane].valid <= 1'b1;
            report[lane].event_data <= event_data;
            last_report[channel] = cycle;
          end
        end
      end

      tready <= $urandom_range(0, 99) < ready_percent;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic apply_reset();
    #2 rst_n = 1'b0;
    wait_cycles(3);
    #2 rst_n = 1'b1;
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!buffer_ready || u_dut.u_admit.busy) begin
      @(posedge clk);
      if (++waited > 3 * Entries) begin
        $error("buffer not ready after %0d cycles", waited);
        errors++;
        break;
      end
    end
  endtask

  task automatic drain_stream();
    int waited;
    report_percent = 0;
    ready_percent = 100;
    waited = 0;
    wait_cycles(4);
    while (!idle || tvalid || eng_pending || time_word.valid || eng_left != 0 || spec_queued != 0 ||
           spec_word.valid || wave_queued != 0 || wave_word.valid) begin
      @(posedge clk);
      if (++waited > 200_000) begin
        $error("stream did not drain");
        errors++;
        break;
      end
    end
    wait_cycles(4);
  endtask

  function automatic int resident_total();
    int total;
    total = 0;
    for (int channel = 0; channel < Channels; channel++) total += model_resident[channel];
    return total;
  endfunction

  // Event words over a window, against LINK_BUDGET words per 4,500 cycles
  task automatic measure_budget(int budget);
    int start_words;
    int expected;
    int span;
    span = 22_500;
    for (int channel = 0; channel < Channels; channel++) last_report[channel] = -1000;
    report_percent = 100;
    min_gap = 64;
    ready_percent = 0;
    wait_cycles(6_000);
    cfg.sys.link_budget = 16'(budget);
    ready_percent = 100;
    wait_cycles(100);
    start_words = event_words;
    wait_cycles(span);
    expected = budget * span / CYCLES_PER_WINDOW;
    cfg.sys.link_budget = 16'd4500;
    $display("budget %0d: %0d event words in %0d cycles, expected %0d", budget,
             event_words - start_words, span, expected);
    if (event_words - start_words > expected + int'(cfg.sys.budget_burst) + 2 ||
        event_words - start_words < expected - 2) begin
      $error("budget %0d: %0d event words, expected %0d", budget, event_words - start_words,
             expected);
      errors++;
    end
    drain_stream();
  endtask

  // Buffer address of a queued event
  function automatic int find_entry(logic [63:0] image);
    for (int addr = 0; addr < Entries; addr++) begin
      if (u_evbuf.u_data_ram.mem[addr][63:0] == image) return addr;
    end
    return -1;
  endfunction

  // A channel with at least count events queued in the model
  function automatic int long_channel(int count);
    for (int channel = 0; channel < Channels; channel++) begin
      if (model_queue[channel].size() >= count) return channel;
    end
    return -1;
  endfunction

  initial begin
    int addr;
    int channel;
    int start_words;
    int start_cycle;
    int share[Channels];
    int window_start[Channels];
    int backlog_min;
    int lost_before;
    int expected_words;
    int spec_before;
    int time_before_count;
    int waited;

    cfg = '0;
    cfg.sys = SYS_CFG_RESET;
    for (int channel = 0; channel < Channels; channel++) cfg.ch[channel] = CH_CFG_RESET;

    // Reports in the first cycle after reset are dropped while the buffer rebuilds
    apply_reset();
    report_percent = 100;
    min_gap = 64;
    wait_cycles(200);
    report_percent = 0;
    wait_cycles(4);
    for (int channel = 0; channel < Channels; channel++) begin
      if (lost[channel] != flux[channel] || flux[channel] == 0) begin
        $error("channel %0d: %0d of %0d reports lost during the rebuild", channel, lost[channel],
               flux[channel]);
        errors++;
      end
    end
    wait_ready();

    // Random traffic, backpressure and priority packets
    report_percent = 30;
    min_gap = 64;
    ready_percent = 50;
    time_percent = 20;
    eng_period = 3_000;
    spec_period = 2_500;
    wave_period = 1_700;
    wait_cycles(20_000);
    spec_period = 0;
    wave_period = 0;

    // Heavy random drop: small share and ramp, slow sink
    cfg.sys.share = 12'd6;
    cfg.sys.ramp = 4'd2;
    ready_percent = 15;
    report_percent = 100;
    min_gap = 64;
    wait_cycles(15_000);
    cfg.sys.lfsr_seed = 16'h1234;
    wait_cycles(5_000);
    cfg.sys.ramp  = 4'd0;
    cfg.sys.share = 12'd0;
    wait_cycles(3_000);
    cfg.sys.share = SYS_CFG_RESET.share;
    cfg.sys.ramp = SYS_CFG_RESET.ramp;
    time_percent = 0;
    eng_period = 0;
    drain_stream();
    if (drops < 100) begin
      $error("only %0d random drops exercised", drops);
      errors++;
    end

    // Back to back at full rate
    cfg.sys.link_budget = 16'd4500;
    ready_percent = 0;
    report_percent = 100;
    min_gap = 64;
    wait_cycles(4_000);
    report_percent = 0;
    ready_percent  = 100;
    wait_cycles(8);
    start_words = event_words;
    start_cycle = cycle;
    wait_cycles(1_000);
    $display("full rate: %0d event words in %0d cycles", event_words - start_words,
             cycle - start_cycle);
    if (event_words - start_words != cycle - start_cycle) begin
      $error("full rate: %0d event words in %0d cycles", event_words - start_words,
             cycle - start_cycle);
      errors++;
    end
    drain_stream();

    // Budget rate at several settings
    measure_budget(450);
    measure_budget(1500);
    measure_budget(2000);
    cfg.sys.link_budget = 16'd4500;

    // Fairness: channel 5 offers ten times the others, the link a quarter of the offer
    for (int channel = 0; channel < Channels; channel++) begin
      packets_sent[channel] = 0;
      last_report[channel]  = -1000;
    end
    heavy_channel = 5;
    min_gap = 640;
    report_percent = 100;
    cfg.sys.link_budget = 16'd90;
    cfg.sys.share = 12'd2048;
    ready_percent = 100;
    spec_period = 4_000;
    wave_period = 3_000;
    wait_cycles(30_000);
    for (int window = 0; window < 4; window++) begin
      int total;
      int backlogged;
      for (int channel = 0; channel < Channels; channel++) begin
        window_start[channel] = packets_sent[channel];
      end
      wait_cycles(20_000);
      total = 0;
      backlogged = 0;
      for (int channel = 0; channel < Channels; channel++) begin
        share[channel] = packets_sent[channel] - window_start[channel];
        total += share[channel];
        if (model_resident[channel] > 1) backlogged++;
      end
      $display("fairness window %0d: %0d packets, %0d backlogged, heavy %0d, channel 0 %0d",
               window, total, backlogged, share[5], share[0]);
      for (int channel = 0; channel < Channels; channel++) begin
        if (model_resident[channel] > 1 && backlogged != 0 &&
            share[channel] * 10 < total * 9 / backlogged) begin
          $error("fairness: channel %0d sent %0d of %0d with %0d backlogged", channel,
                 share[channel], total, backlogged);
          errors++;
        end
      end
    end
    heavy_channel = -1;
    spec_period = 0;
    wave_period = 0;
    cfg.sys.link_budget = 16'd4500;
    cfg.sys.share = SYS_CFG_RESET.share;
    drain_stream();

    // MIN_RESERVE raised while one channel holds every unreserved entry
    cfg.sys.min_reserve = 9'd16;
    cfg.sys.share = 12'd4095;
    ready_percent = 0;
    only_channel = 0;
    min_gap = 4;
    report_percent = 100;
    while (resident_total() < Entries - 15 * 16) @(posedge clk);
    wait_cycles(400);
    only_channel = -1;
    min_gap = 64;
    wait_cycles(3_000);
    reserve_admits = 0;
    cfg.sys.min_reserve = 9'd256;
    wait_cycles(5_000);
    if (reserve_admits != 0) begin
      $error("%0d reports admitted under a raised reserve with no free entry", reserve_admits);
      errors++;
    end
    ready_percent = 40;
    wait_cycles(20_000);
    if (reserve_admits == 0) begin
      $error("a raised reserve was never honoured as entries freed up");
      errors++;
    end
    $display("raised reserve: %0d admissions under reserve while draining", reserve_admits);
    cfg.sys.min_reserve = SYS_CFG_RESET.min_reserve;
    cfg.sys.share = SYS_CFG_RESET.share;
    drain_stream();

    // Flush with an event packet on the stream and the sink stalled
    report_percent = 80;
    min_gap = 64;
    ready_percent = 60;
    wait_cycles(3_000);
    report_percent = 0;
    ready_percent  = 100;
    while (!(tvalid && tdata[31] && expect_header)) @(posedge clk);
    ready_percent = 0;
    @(posedge clk);
    lost_before = 0;
    for (int channel = 0; channel < Channels; channel++) lost_before += lost[channel];
    flush <= 1'b1;
    @(posedge clk);
    flush <= 1'b0;
    report_percent = 50;
    wait_cycles(300);
    report_percent = 0;
    wait_cycles(100);
    ready_percent = 100;
    wait_ready();
    wait_cycles(20);
    for (int channel = 0; channel < Channels; channel++) begin
      if (flux[channel] - lost[channel] - sent[channel] != 0 || model_resident[channel] != 0) begin
        $error("after flush channel %0d: FLUX-LOST-SENT %0d", channel,
               flux[channel] - lost[channel] - sent[channel]);
        errors++;
      end
    end
    drain_stream();

    // An uncorrectable data word loses that event only
    report_percent = 100;
    ready_percent  = 0;
    wait_cycles(3_000);
    report_percent = 0;
    wait_cycles(20);
    channel = long_channel(8);
    poisoned_image = model_queue[channel][5];
    addr = find_entry(poisoned_image);
    u_evbuf.u_data_ram.mem[addr][3] ^= 1'b1;
    u_evbuf.u_data_ram.mem[addr][50] ^= 1'b1;
    drain_stream();
    if (data_drops != 1) begin
      $error("%0d uncorrectable data drops, expected 1", data_drops);
      errors++;
    end

    // An uncorrectable link word empties every list into LOST
    report_percent = 100;
    ready_percent  = 0;
    wait_cycles(3_000);
    report_percent = 0;
    wait_cycles(20);
    channel = long_channel(8);
    addr = find_entry(model_queue[channel][5]);
    u_evbuf.u_link_ram.mem[addr][2] ^= 1'b1;
    u_evbuf.u_link_ram.mem[addr][7] ^= 1'b1;
    ready_percent = 30;
    while (list_resets == 0) @(posedge clk);
    wait_ready();
    wait_cycles(20);
    for (int index = 0; index < Channels; index++) begin
      if (flux[index] - lost[index] - sent[index] != model_resident[index]) begin
        $error("after a list reset channel %0d: FLUX-LOST-SENT %0d, model %0d", index,
               flux[index] - lost[index] - sent[index], model_resident[index]);
        errors++;
      end
    end
    drain_stream();

    // Spectrum words paced by SPEC_BUDGET, after the burst was lowered with the count at its cap
    cfg.sys.spec.budget = 16'd4500;
    cfg.sys.spec.burst  = 16'd2000;
    wait_cycles(2_500);
    cfg.sys.spec.budget = 16'd2250;
    cfg.sys.spec.burst  = 16'(SpecWords);
    wait_cycles(10);
    if (model_credits[1] != SpecWords) begin
      $error("spectrum counter %0d after lowering the burst to %0d", model_credits[1], SpecWords);
      errors++;
    end
    @(negedge clk);
    spec_queued = 1_000;
    wait_cycles(3_000);
    start_words = spec_words_sent;
    wait_cycles(20_000);
    expected_words = 2250 * 20_000 / CYCLES_PER_WINDOW;
    $display("spectrum budget 2250: %0d spectrum words in 20000 cycles, expected %0d",
             spec_words_sent - start_words, expected_words);
    if (spec_words_sent - start_words > expected_words + SpecWords ||
        spec_words_sent - start_words < expected_words - SpecWords) begin
      $error("spectrum budget 2250: %0d words, expected %0d", spec_words_sent - start_words,
             expected_words);
      errors++;
    end

    // A spectrum packet short of credits lets events pass, and then goes ahead of them
    cfg.sys.spec.budget = 16'd0;
    @(negedge clk);
    spec_queued = spec_index != 0 || spec_word.valid ? 2 : 1;
    report_percent = 50;
    min_gap = 64;
    wait_cycles(3_000);
    if (model_credits[1] >= SpecWords || !spec_word.valid) begin
      $error("no spectrum packet waits for credits: %0d credits, valid %b", model_credits[1],
             spec_word.valid);
      errors++;
    end
    start_words = event_words;
    spec_before = spec_packets;
    wait_cycles(5_000);
    $display("spectrum waiting for credits: %0d event words in 5000 cycles",
             event_words - start_words);
    if (event_words - start_words < 1_000 || spec_packets != spec_before) begin
      $error("spectrum waiting for credits: %0d event words, %0d spectrum packets",
             event_words - start_words, spec_packets - spec_before);
      errors++;
    end
    cfg.sys.spec.budget = 16'd4500;
    wait_cycles(2_000);
    if (spec_packets == spec_before) begin
      $error("spectrum packet not sent once its counter could pay");
      errors++;
    end
    cfg.sys.spec.burst = SYS_CFG_RESET.spec.burst;
    drain_stream();

    // Waveform words paced by WAVE_BUDGET, with the cap at the largest packet
    cfg.sys.snap.budget = 16'd4500;
    cfg.sys.snap.burst  = 16'd3000;
    wait_cycles(3_500);
    cfg.sys.snap.budget = 16'd2250;
    cfg.sys.snap.burst  = 16'd100;
    wait_cycles(10);
    if (model_credits[2] != WaveWordsMax) begin
      $error("waveform counter %0d after lowering the burst below a packet", model_credits[2]);
      errors++;
    end
    @(negedge clk);
    wave_queued = 1_000;
    wait_cycles(3_000);
    start_words = wave_words_sent;
    wait_cycles(20_000);
    expected_words = 2250 * 20_000 / CYCLES_PER_WINDOW;
    $display("waveform budget 2250: %0d waveform words in 20000 cycles, expected %0d",
             wave_words_sent - start_words, expected_words);
    if (wave_words_sent - start_words > expected_words + WaveWordsMax ||
        wave_words_sent - start_words < expected_words - WaveWordsMax) begin
      $error("waveform budget 2250: %0d words, expected %0d", wave_words_sent - start_words,
             expected_words);
      errors++;
    end

    // WAVE_BUDGET lowered to 0 while a full-length packet is on the stream: it runs to its end
    wave_fixed_length = WaveWordsMax;
    while (!(in_wave && !expect_header && wave_head_length == WaveWordsMax)) @(posedge clk);
    cfg.sys.snap.budget = 16'd0;
    spec_before = wave_packets;
    waited = 0;
    while (wave_packets == spec_before && waited < 1_000) begin
      @(posedge clk);
      waited++;
    end
    $display("WAVE_BUDGET 0 in mid-packet: packet ended %0d cycles later", waited);
    if (wave_packets != spec_before + 1) begin
      $error("waveform packet stalled after WAVE_BUDGET fell to 0");
      errors++;
    end
    wave_fixed_length = 0;

    // A waveform packet short of credits lets events pass, and then goes ahead of them
    @(negedge clk);
    wave_queued = wave_index != 0 || wave_word.valid ? 2 : 1;
    report_percent = 50;
    min_gap = 64;
    wait_cycles(3_000);
    if (model_credits[2] >= int'(wave_word.words) || !wave_word.valid) begin
      $error("no waveform packet waits for credits: %0d credits, valid %b", model_credits[2],
             wave_word.valid);
      errors++;
    end
    start_words = event_words;
    spec_before = wave_packets;
    wait_cycles(5_000);
    $display("waveform waiting for credits: %0d event words in 5000 cycles",
             event_words - start_words);
    if (event_words - start_words < 1_000 || wave_packets != spec_before) begin
      $error("waveform waiting for credits: %0d event words, %0d waveform packets",
             event_words - start_words, wave_packets - spec_before);
      errors++;
    end
    cfg.sys.snap.budget = 16'd4500;
    wait_cycles(2_000);
    if (wave_packets == spec_before) begin
      $error("waveform packet not sent once its counter could pay");
      errors++;
    end
    cfg.sys.snap.burst = SYS_CFG_RESET.snap.burst;
    drain_stream();

    // Spectrum and waveform packets both waiting with full counters: the monitor checks that
    // the spectrum goes first
    wait_cycles(3_000);
    @(negedge clk);
    spec_queued = 4;
    wave_queued = 4;
    drain_stream();
    if (spec_over_wave == 0) begin
      $error("no spectrum packet started while a waveform packet could pay");
      errors++;
    end

    // LINK_BUDGET 0 with exactly one credit and events waiting: no event word may go, and a
    // time packet behind them must
    cfg.sys.link_budget = 16'd0;
    report_percent = 100;
    min_gap = 64;
    wait_cycles(1_000);
    report_percent = 0;
    wait_cycles(20);
    while (tvalid) @(posedge clk);
    if (model_credits[0] == 0) begin
      cfg.sys.link_budget = 16'd4500;
      @(posedge clk);
      cfg.sys.link_budget = 16'd0;
      wait_cycles(4);
    end
    if (model_credits[0] != 1 || resident_total() == 0) begin
      $error("hang case not reached: %0d credits, %0d events waiting", model_credits[0],
             resident_total());
      errors++;
    end
    start_words = event_words;
    time_before_count = time_packets;
    wait_cycles(2_000);
    @(negedge clk);
    time_source.push_back({3'b000, PACKET_PPS, 26'h155_5555});
    time_last_source.push_back(1'b0);
    time_source.push_back(32'h1234_5678);
    time_last_source.push_back(1'b1);
    waited = 0;
    while (time_packets == time_before_count && waited < 200) begin
      @(posedge clk);
      waited++;
    end
    wait_cycles(100);
    $display("one credit at LINK_BUDGET 0: %0d event words, time packet after %0d cycles",
             event_words - start_words, waited);
    if (event_words != start_words || time_packets != time_before_count + 1 ||
        model_credits[0] != 1) begin
      $error("one credit at LINK_BUDGET 0: %0d event words, %0d time packets, %0d credits",
             event_words - start_words, time_packets - time_before_count, model_credits[0]);
      errors++;
    end

    // BUDGET_BURST 1 still pays whole packets, from a cap of 2
    cfg.sys.budget_burst = 16'd1;
    cfg.sys.link_budget = 16'd450;
    report_percent = 100;
    wait_cycles(100);
    start_words = event_words;
    wait_cycles(5_000);
    $display("BUDGET_BURST 1: %0d event words in 5000 cycles", event_words - start_words);
    if (event_words - start_words < 5_000 * 450 / CYCLES_PER_WINDOW - 4) begin
      $error("BUDGET_BURST 1: %0d event words in 5000 cycles", event_words - start_words);
      errors++;
    end
    cfg.sys.budget_burst = SYS_CFG_RESET.budget_burst;
    cfg.sys.link_budget  = 16'd4500;
    drain_stream();

    // Reset in mid-traffic
    report_percent = 40;
    ready_percent = 70;
    time_percent = 20;
    eng_period = 2_000;
    spec_period = 1_500;
    wave_period = 1_300;
    wait_cycles(6_000);
    apply_reset();
    report_percent = 40;
    wait_ready();
    wait_cycles(6_000);
    time_percent = 0;
    eng_period   = 0;
    spec_period  = 0;
    wave_period  = 0;
    drain_stream();

    $display("decisions %0d, random drops %0d, data drops %0d, list resets %0d", decisions, drops,
             data_drops, list_resets);
    $display("time packets %0d, engineering packets %0d, spectrum packets %0d", time_packets,
             eng_packets, spec_packets);
    if (time_packets < 20 || eng_packets < 5 || spec_packets < 40) begin
      $error("too few priority packets: %0d time, %0d engineering, %0d spectrum", time_packets,
             eng_packets, spec_packets);
      errors++;
    end
    $display("waveform packets %0d, %0d of the longest and %0d of the shortest length",
             wave_packets, wave_full_packets, wave_short_packets);
    if (wave_packets < 40 || wave_full_packets == 0 || wave_short_packets == 0) begin
      $error("too few waveform packets: %0d, %0d longest, %0d shortest", wave_packets,
             wave_full_packets, wave_short_packets);
      errors++;
    end
    if (wave_sent_pulses != wave_packets) begin
      $error("%0d wave_sent pulses for %0d waveform packets", wave_sent_pulses, wave_packets);
      errors++;
    end
    if (spec_sent_pulses != spec_packets) begin
      $error("%0d spec_sent pulses for %0d spectrum packets", spec_sent_pulses, spec_packets);
      errors++;
    end
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #100_000_000;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
