// Rates unit test: counters, group latch and engineering packets against a scoreboard
module tb;
  import hdq_pkg::*;

  localparam int unsigned Fields = 10;
  localparam int unsigned PacketWords = 189;
  localparam int unsigned PeriodMs = 1;
  localparam longint unsigned SamplesPerPeriod = 64'(SAMPLES_PER_MS) * PeriodMs;

  typedef enum int {
    F_FLUX,
    F_LOST,
    F_SENT,
    F_LIVE,
    F_NORMAL,
    F_ULTRAWIDE,
    F_SATURATED,
    F_PILEUP,
    F_MERGED,
    F_VETOED
  } field_e;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  hdq_cfg_t                                            cfg;
  hdq_time_t                                           time_code;
  hdq_count_inc_t [NUM_CHANNELS-1:0]                   count_inc;
  logic           [NUM_CHANNELS-1:0]                   merged_inc;
  logic           [NUM_CHANNELS-1:0]                   vetoed_inc;
  hdq_ch_status_t [   NUM_LANES-1:0]                   lane_status;
  logic           [NUM_CHANNELS-1:0][SAMPLE_WIDTH-1:0] baseline;
  hdq_status_t                                         status;
  logic           [ COUNT_WIDTH-1:0]                   free_count;
  hdq_cnt_req_t                                        cnt_req;
  hdq_cnt_rsp_t                                        cnt_rsp;
  logic                                                eng_pending;
  logic                                                eng_grant;
  hdq_word_t                                           eng_word;
  logic                                                eng_ready;
  logic                                                eng_merged;
  logic                                                ms_tick;
  logic           [NUM_CHANNELS-1:0][COUNTER_WIDTH-1:0] live_count;

  hdq_rates dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .time_code  (time_code),
      .count_inc  (count_inc),
      .merged_inc (merged_inc),
      .vetoed_inc (vetoed_inc),
      .lane_status(lane_status),
      .baseline   (baseline),
      .status     (status),
      .free_count (free_count),
      .cnt_req    (cnt_req),
      .cnt_rsp    (cnt_rsp),
      .eng_pending(eng_pending),
      .eng_grant  (eng_grant),
      .eng_word   (eng_word),
      .eng_ready  (eng_ready),
      .eng_merged (eng_merged),
      .ms_tick    (ms_tick),
      .live_count (live_count)
  );

  longint unsigned cycle = 0;
  int unsigned     errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(input string message);
    $error("cycle %0d: %s", cycle, message);
    errors++;
    if (errors > 20) $fatal(1, "too many errors");
  endfunction

  // ---------------------------------------------------------------------------
  // Scoreboard
  // ---------------------------------------------------------------------------
  bit [31:0] m_count          [NUM_CHANNELS][Fields];
  bit [31:0] m_latch          [NUM_CHANNELS][Fields];
  bit [31:0] d_cur            [NUM_CHANNELS][Fields];
  bit [31:0] d_prev           [NUM_CHANNELS][Fields];
  bit [15:0] m_latch_baseline;
  int        m_latch_channel;
  bit [7:0] m_single, m_double, m_drops, m_merges;
  longint unsigned m_samples;
  bit              m_pending;
  bit              m_merged_pulse;
  int unsigned     m_sequence;

  typedef struct {
    longint unsigned due;
    bit [31:0]       data;
    int unsigned     addr;
  } read_t;

  read_t        m_reads [$];
  bit    [31:0] m_packet[$];

  int unsigned n_reads, n_latched_reads, n_live_other, n_resident, n_packets, n_merges;
  int unsigned n_words, n_stalls, n_saturated, n_resets, n_ticks, n_busy_ticks, n_ms_ticks;

  function automatic void model_reset();
    foreach (m_count[ch, f]) m_count[ch][f] = 0;
    foreach (m_latch[ch, f]) m_latch[ch][f] = 0;
    foreach (d_prev[ch, f]) d_prev[ch][f] = 0;
    m_latch_channel = -1;
    m_latch_baseline = 0;
    m_single = 0;
    m_double = 0;
    m_drops = 0;
    m_merges = 0;
    m_samples = 0;
    m_pending = 0;
    m_merged_pulse = 0;
    m_sequence = 0;
    m_reads.delete();
    m_packet.delete();
  endfunction

  function automatic bit [31:0] field_value(input bit [31:0] group[Fields], input int index,
                                            input bit [15:0] base);
    // Address order: FLUX LOST SENT RESIDENT LIVE ... VETOED BASELINE
    case (index)
      0: return group[F_FLUX];
      1: return group[F_LOST];
      2: return group[F_SENT];
      3: return group[F_FLUX] - group[F_LOST] - group[F_SENT];
      11: return {{16{base[15]}}, base};
      default: return group[index-1];
    endcase
  endfunction

  function automatic bit [7:0] saturate(input bit [7:0] count, input int unsigned increment);
    return 8'(count + increment > 8'hFF ? 8'hFF : count + increment);
  endfunction

  function automatic bit [31:0] error_word();
    return {m_merges, m_drops, m_double, m_single};
  endfunction

  task automatic model_step();
    bit tick;
    bit [15:0] header_sequence;
    if (!rst_n) begin
      model_reset();
      return;
    end

    // Outputs of this cycle
    if (eng_pending !== m_pending)
      fail($sformatf("eng_pending %0d, expected %0d", eng_pending, m_pending));
    if (eng_merged !== m_merged_pulse)
      fail($sformatf("eng_merged %0d, expected %0d", eng_merged, m_merged_pulse));
    if (cnt_rsp.valid) begin
      if (m_reads.size() == 0 || m_reads[0].due != cycle) begin
        fail("counter answer without a request due now");
      end else begin
        read_t r = m_reads.pop_front();
        if (cnt_rsp.data !== r.data) begin
          fail($sformatf("read of %03h gave %h, expected %h", r.addr, cnt_rsp.data, r.data));
        end
      end
    end else if (m_reads.size() != 0 && m_reads[0].due <= cycle) begin
      fail($sformatf("read of %03h not answered", m_reads[0].addr));
      void'(m_reads.pop_front());
    end
    if (eng_word.valid && eng_ready) begin
      n_words++;
      if (m_packet.size() == 0) begin
        fail("engineering word without a packet");
      end else begin
        bit [31:0] expected = m_packet.pop_front();
        if (eng_word.data !== expected) begin
          fail($sformatf(
               "engineering word %0d is %h, expected %h",
               PacketWords - 1 - m_packet.size(),
               eng_word.data,
               expected
               ));
        end
        if (eng_word.last !== (m_packet.size() == 0)) begin
          fail(
              $sformatf(
              "engineering word %0d with last %0d", PacketWords - 1 - m_packet.size(), eng_word.last
              ));
        end
      end
    end

    // LIVE as a read presented in this cycle sees it
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      if (live_count[ch] !== m_count[ch][F_LIVE]) begin
        fail($sformatf("live_count[%0d] %h, expected %h", ch, live_count[ch], m_count[ch][F_LIVE]));
      end
    end

    // Reads see the counters before this cycle's increments
    if (cnt_req.valid) begin
      read_t r;
      int unsigned ch = cnt_req.addr[9:6];
      int unsigned index = cnt_req.addr[5:2];
      r.due  = cycle + 2;
      r.addr = cnt_req.addr;
      n_reads++;
      if (cnt_req.addr == 12'h038) begin
        r.data = error_word();
      end else if (index == 0) begin
        m_latch[ch] = m_count[ch];
        m_latch_channel = ch;
        m_latch_baseline = baseline[ch];
        r.data = m_count[ch][F_FLUX];
      end else if (m_latch_channel == int'(ch)) begin
        r.data = field_value(m_latch[ch], index, m_latch_baseline);
        n_latched_reads++;
      end else begin
        r.data = field_value(m_count[ch], index, baseline[ch]);
        n_live_other++;
      end
      if (index == 3) n_resident++;
      m_reads.push_back(r);
    end

    // Increments reach the counters two edges after the cycle that presents them
    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      d_cur[ch][F_FLUX] = count_inc[ch].flux;
      d_cur[ch][F_LOST] = count_inc[ch].lost;
      d_cur[ch][F_SENT] = count_inc[ch].sent;
      d_cur[ch][F_LIVE] = 0;
      d_cur[ch][F_NORMAL] = count_inc[ch].normal;
      d_cur[ch][F_ULTRAWIDE] = count_inc[ch].ultrawide;
      d_cur[ch][F_SATURATED] = count_inc[ch].saturated;
      d_cur[ch][F_PILEUP] = count_inc[ch].pileup;
      d_cur[ch][F_MERGED] = merged_inc[ch];
      d_cur[ch][F_VETOED] = vetoed_inc[ch];
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_status[lane].valid && lane_status[lane].live) begin
        d_cur[lane*NUM_SLOTS+lane_status[lane].slot][F_LIVE] = 1;
      end
    end
    foreach (m_count[ch, f]) m_count[ch][f] += d_prev[ch][f];
    d_prev = d_cur;

    // Period tick and request
    tick   = 0;
    if (time_code.sample_start) begin
      m_samples++;
      tick = m_samples % SamplesPerPeriod == 0;
      if (tick) n_ticks++;
    end
    if (ms_tick !== (time_code.sample_start && m_samples % SAMPLES_PER_MS == 0)) begin
      fail($sformatf("ms_tick %0d at sample %0d", ms_tick, m_samples));
    end
    if (ms_tick) n_ms_ticks++;
    m_merged_pulse = tick && m_pending && !eng_grant;
    if (m_merged_pulse) n_merges++;
    if (tick && m_packet.size() != 0) n_busy_ticks++;
    m_single = saturate(m_single, status.single_errors);
    m_double = saturate(m_double, status.double_error);
    m_drops  = saturate(m_drops, status.time_fifo_drops);
    m_merges = saturate(m_merges, m_merged_pulse);
    if (m_single == 8'hFF) n_saturated++;

    // The snapshot holds every increment presented up to the grant cycle
    if (eng_grant) begin
      if (m_packet.size() != 0) fail("grant while a packet is on its way");
      m_packet.delete();
      header_sequence = 16'(m_sequence);
      m_sequence++;
      m_packet.push_back({1'b0, 2'b00, 3'd3, 10'd0, header_sequence});
      m_packet.push_back({8'd0, time_code.sample_count[47:24]});
      m_packet.push_back({4'd0, time_code.sample_count[23:0], 4'd0});
      for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
        bit [31:0] group[Fields];
        foreach (group[f]) group[f] = m_count[ch][f] + d_cur[ch][f];
        for (int index = 0; index < 11; index++) begin
          m_packet.push_back(field_value(group, index, 0));
        end
      end
      for (int pair = 0; pair < NUM_CHANNELS / 2; pair++) begin
        m_packet.push_back({baseline[2*pair+1], baseline[2*pair]});
      end
      m_packet.push_back({16'(free_count), 8'd0, status.align_error, status.lane_locked});
      m_packet.push_back(error_word());
      n_packets++;
    end
    m_pending = tick || (m_pending && !eng_grant);
  endtask

  always @(negedge clk) model_step();

  // ---------------------------------------------------------------------------
  // Sources
  // ---------------------------------------------------------------------------
  int unsigned       inc_percent = 20;
  int unsigned       ready_percent = 70;
  int unsigned       read_percent = 20;
  bit                grant_hold = 0;
  bit                grant_on_tick = 0;
  int unsigned       n_tick_grants = 0;
  bit                flood_single = 0;
  bit                in_flight = 0;
  bit          [1:0] phase = 0;
  int unsigned       focus_channel = 0;

  always @(posedge clk) begin
    phase <= phase + 1;
    time_code.sample_start <= phase == 2'd3;
    if (time_code.sample_start) time_code.sample_count <= time_code.sample_count + 1;

    for (int ch = 0; ch < NUM_CHANNELS; ch++) begin
      hdq_count_inc_t inc;
      inc = '0;
      if ($urandom_range(99) < inc_percent) begin
        inc.flux = 1;
        case ($urandom_range(
            2
        ))
          0: inc.normal = 1;
          1: inc.ultrawide = 1;
          default: inc.saturated = 1;
        endcase
        inc.pileup = $urandom_range(3) == 0;
      end
      if ($urandom_range(99) < inc_percent) inc.lost = 2'($urandom);
      if ($urandom_range(99) < inc_percent) inc.sent = 1;
      count_inc[ch]  <= inc;
      merged_inc[ch] <= $urandom_range(99) < inc_percent / 2;
      vetoed_inc[ch] <= $urandom_range(99) < inc_percent / 2;
      if ($urandom_range(99) < 5) baseline[ch] <= 16'($urandom);
    end
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_status[lane] <= '0;
      lane_status[lane].valid <= $urandom_range(9) != 0;
      lane_status[lane].slot <= phase;
      lane_status[lane].live <= $urandom_range(3) != 0;
    end
    status.single_errors <= (flood_single || $urandom_range(
        99
    ) < 2) ? SINGLE_ERROR_WIDTH'($urandom_range(
        1, 3
    )) : '0;
    status.double_error <= $urandom_range(99) < 1;
    status.time_fifo_drops <= $urandom_range(99) < 1 ? 2'($urandom_range(1, 3)) : 2'd0;
    if ($urandom_range(99) < 2) status.align_error <= 4'($urandom);
    if ($urandom_range(99) < 2) status.lane_locked <= 4'($urandom);
    if ($urandom_range(99) < 5) free_count <= 13'($urandom_range(4096));

    // Counter reads: FLUX often, and often the channel last latched
    cnt_req.valid <= 1'b0;
    if (rst_n && $urandom_range(99) < read_percent) begin
      automatic int unsigned r = $urandom_range(99);
      automatic int unsigned ch = ($urandom_range(2) == 0) ? $urandom_range(15) : focus_channel;
      automatic int unsigned index = $urandom_range(11);
      cnt_req.valid <= 1'b1;
      if (r < 5) begin
        cnt_req.addr <= 12'h038;
      end else begin
        if (r < 30) begin
          index = 0;
          focus_channel = ch;
        end
        cnt_req.addr <= 12'(REG_COUNTER_BASE + 'h40 * ch + 4 * index);
      end
    end

    // Engineering grant, one cycle, only with nothing on its way
    eng_grant <= 1'b0;
    if (eng_grant) in_flight <= 1'b1;
    if (eng_pending && !eng_grant && !in_flight && !grant_hold && $urandom_range(99) < 10) begin
      eng_grant <= 1'b1;
    end
    if (grant_on_tick && eng_pending && !eng_grant && !in_flight && phase == 2'd3 &&
        (m_samples + 1) % SamplesPerPeriod == 0) begin
      eng_grant <= 1'b1;
      n_tick_grants++;
    end
    eng_ready <= $urandom_range(99) < ready_percent;
    if (eng_word.valid && !eng_ready) n_stalls++;
  end

  always @(negedge clk) begin
    if (!rst_n) in_flight <= 1'b0;
    else if (eng_word.valid && eng_ready && eng_word.last) in_flight <= 1'b0;
  end

  // Words must hold until taken
  hdq_word_t held_word;
  bit        held = 0;

  always @(posedge clk) begin
    if (rst_n && held && !eng_grant && eng_word !== held_word) begin
      fail("engineering word changed before its handshake");
    end
    held      <= eng_word.valid && !eng_ready;
    held_word <= eng_word;
  end

  task automatic idle_cycles(input longint unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_packets(input int unsigned count);
    int unsigned target = n_packets + count;
    while (n_packets < target) @(posedge clk);
    while (in_flight || eng_grant) @(posedge clk);
  endtask

  initial begin
    cfg = '0;
    cfg.sys = SYS_CFG_RESET;
    cfg.sys.eng_period_ms = 10'(PeriodMs);
    time_code = '0;
    time_code.locked = 1'b1;
    time_code.sample_count = {24'h00ABCD, 24'hFFF000};
    count_inc = '0;
    merged_inc = '0;
    vetoed_inc = '0;
    lane_status = '0;
    baseline = '0;
    status = '0;
    free_count = 13'd4096;
    cnt_req = '0;
    eng_grant = 1'b0;
    eng_ready = 1'b0;
    model_reset();

    idle_cycles(4);
    rst_n <= 1'b1;

    // Counters and the group latch under random traffic, and the first packets
    wait_packets(2);

    // Back-to-back reads
    read_percent = 100;
    idle_cycles(2000);
    read_percent = 20;

    // A tick that finds the request still waiting is merged
    grant_hold   = 1;
    idle_cycles(2 * SamplesPerPeriod * CYCLES_PER_SAMPLE + 100);
    grant_hold = 0;
    wait_packets(1);

    // Sink stalled for a whole period while a packet streams
    ready_percent = 0;
    wait (in_flight);
    idle_cycles(SamplesPerPeriod * CYCLES_PER_SAMPLE + 1000);
    ready_percent = 70;
    wait_packets(1);

    // A grant in the very cycle of a tick: the tick is a new request, not a merge
    grant_hold = 1;
    grant_on_tick = 1;
    wait (n_tick_grants != 0);
    grant_on_tick = 0;
    grant_hold = 0;
    wait_packets(1);

    // Saturating error count
    flood_single = 1;
    idle_cycles(300);
    flood_single = 0;
    cnt_req.valid <= 1'b0;

    // Reset with a packet on its way, then one more packet
    wait (in_flight);
    idle_cycles(50);
    rst_n <= 1'b0;
    n_resets++;
    idle_cycles(3);
    rst_n <= 1'b1;
    wait_packets(1);
    idle_cycles(100);

    if (n_packets < 5 || n_merges == 0 || n_busy_ticks == 0 || n_latched_reads < 100 ||
        n_live_other < 100 || n_resident < 50 || n_saturated == 0 || n_stalls == 0 ||
        n_resets == 0 || n_tick_grants == 0 || n_ms_ticks < 5) begin
      fail("a scenario was not reached");
    end
    $display("reads %0d (latched %0d, other channel %0d, resident %0d)", n_reads, n_latched_reads,
             n_live_other, n_resident);
    $display("packets %0d, words %0d, ticks %0d, merges %0d, ticks while streaming %0d", n_packets,
             n_words, n_ticks, n_merges, n_busy_ticks);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    #30ms;
    $fatal(1, "watchdog");
  end

endmodule
