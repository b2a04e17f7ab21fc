// Unit testbench of the snapshot unit against a behavioural model of the specification
module tb;
  import hdq_pkg::*;

  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned Slots = NUM_SLOTS;
  localparam int unsigned Channels = NUM_CHANNELS;
  localparam int unsigned Captures = SNAP_CHANNELS;
  localparam int unsigned CodeWidth = SNAP_CODE_WIDTH;
  localparam int unsigned RegionWords = SNAP_REGION_WORDS;
  // Port cycle of sample period 0, the first one after reset
  localparam longint FirstPeriod = 20;
  localparam int unsigned OpenDelay = 19;
  localparam int unsigned TakeDelay = 18;
  localparam int unsigned StatusCycle = 8;

  typedef enum int {
    MODEL_IDLE,
    MODEL_ARMED,
    MODEL_BUSY
  } model_state_e;

  typedef struct {
    longint qualify;
    int     channel;
    int     lag;
  } open_t;

  typedef struct {
    longint period;
    longint value;
  } load_t;

  typedef struct {
    longint cycle;
    int     channel;
  } take_t;

  // A record the model accepted, with what its packets need
  typedef struct {
    int                 sequence_number;
    snap_source_e       source;
    int                 trigger;
    int                 number;
    longint             first;
    longint             last;
    longint             decision;
    bit                 offered;
    int                 pre_used;
    logic [47:0]        reference_time;
    hdq_snap_cfg_t      cfg;
  } record_t;

  typedef struct {
    int record_index;
    int capture;
    int single_word;
    int double_word;
  } packet_t;

  logic                               clk = 1'b0;
  logic                               rst_n = 1'b0;
  hdq_snap_cfg_t                      snap_cfg;
  hdq_snap_cmd_t                      snap_cmd;
  hdq_snap_prescale_t                 snap_prescale;
  hdq_time_t                          time_code;
  hdq_snap_tap_t      [   Lanes-1:0]  tap;
  hdq_snap_open_t     [   Lanes-1:0]  open;
  snap_tap_e                          tap_select;
  logic               [Channels-1:0]  settings_take;
  logic               [   Lanes-1:0]  test_pattern;
  logic                               realign;
  hdq_burst_trigger_t                 burst_trigger;
  hdq_wave_word_t                     wave_word;
  logic                               wave_ready;
  logic                               wave_sent;
  hdq_snap_status_t                   snap_status;

  always #1 clk = !clk;

  hdq_snap u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .snap_cfg     (snap_cfg),
      .snap_cmd     (snap_cmd),
      .snap_prescale(snap_prescale),
      .time_code    (time_code),
      .tap          (tap),
      .open         (open),
      .tap_select   (tap_select),
      .settings_take(settings_take),
      .test_pattern (test_pattern),
      .realign      (realign),
      .burst_trigger(burst_trigger),
      .wave_word    (wave_word),
      .wave_ready   (wave_ready),
      .wave_sent    (wave_sent),
      .snap_status  (snap_status)
  );

  int errors = 0;
  // Cycle that the coming rising edge samples, from the first edge after reset
  longint cycle = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // SECDED code of a 32-bit word, written out from the specification's code
  function automatic logic [CodeWidth-1:0] encode(logic [31:0] data);
    logic [5:0] check;
    int unsigned position;
    check = '0;
    position = 3;
    for (int index = 0; index < 32; index++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      if (data[index]) begin
        check ^= 6'(position);
      end
      position++;
    end
    return {^{check, data}, check, data};
  endfunction

  // Time base of the testbench: M(n) = FirstPeriod + 4n, sample_start at M(n) + 3
  load_t loads[$];

  function automatic longint port_of(longint n);
    return FirstPeriod + 4 * n;
  endfunction

  function automatic longint port_period(longint port_cycle);
    return (port_cycle - FirstPeriod) >>> 2;
  endfunction

  function automatic longint first_period_from(longint port_cycle);
    return (port_cycle - FirstPeriod + 3) >>> 2;
  endfunction

  function automatic longint time_base_period(longint port_cycle);
    return (port_cycle - FirstPeriod - 3) >>> 2;
  endfunction

  function automatic logic [47:0] time_of(longint n);
    longint value;
    value = n;
    foreach (loads[index]) begin
      if (n >= loads[index].period) value = loads[index].value + (n - loads[index].period);
    end
    return 48'(value);
  endfunction

  // Tap words. A sample carries its channel, its period and the tap it came from.
  longint invalid_from[Lanes];
  longint invalid_to[Lanes];

  function automatic bit sample_valid(int lane, longint n);
    return !(n >= invalid_from[lane] && n <= invalid_to[lane]);
  endfunction

  function automatic logic [15:0] sample_word(int channel, longint n, snap_tap_e tap_used);
    if (!sample_valid(channel / Slots, n)) return '0;
    return {4'(channel), 12'(n)} ^ {2'(tap_used), 14'd0};
  endfunction

  function automatic int tap_latency(snap_tap_e tap_used);
    return (tap_used inside {TAP_RAW, TAP_BASELINE_SUB}) ? 7 : 15;
  endfunction

  snap_tap_e lane_tap = TAP_RAW;

  always_ff @(posedge clk) begin
    lane_tap <= tap_select;
  end

  open_t opens[$];
  take_t takes[$];
  longint pattern_from[Lanes];
  longint pattern_to[Lanes];
  longint realign_cycles[$];
  bit locked = 1'b0;

  always_comb begin
    longint base;
    time_code = '0;
    tap = '0;
    open = '0;
    settings_take = '0;
    test_pattern = '0;
    realign = 1'b0;
    if (locked && cycle >= FirstPeriod + 3) begin
      base = cycle - FirstPeriod - 3;
      time_code.locked = 1'b1;
      time_code.phase = SLOT_WIDTH'(base % 4);
      time_code.sample_start = base % 4 == 0;
      time_code.sample_count = time_of(base / 4);
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      longint position;
      position = cycle - FirstPeriod - tap_latency(lane_tap);
      if (locked && position >= 0) begin
        tap[lane].valid = sample_valid(lane, position / 4);
        tap[lane].slot = SLOT_WIDTH'(position % 4);
        tap[lane].tap = lane_tap;
        tap[lane].value = sample_word(lane * Slots + int'(position % 4), position / 4, lane_tap);
      end
      test_pattern[lane] = cycle >= pattern_from[lane] && cycle <= pattern_to[lane];
    end
    foreach (opens[index]) begin
      int lane;
      int slot;
      lane = opens[index].channel / Slots;
      slot = opens[index].channel % Slots;
      if (port_of(opens[index].qualify) + slot + OpenDelay == cycle) begin
        open[lane].valid = 1'b1;
        open[lane].slot = SLOT_WIDTH'(slot);
        open[lane].lag = QUAL_WIDTH'(opens[index].lag);
      end
    end
    foreach (takes[index]) begin
      if (takes[index].cycle == cycle) settings_take[takes[index].channel] = 1'b1;
    end
    foreach (realign_cycles[index]) begin
      if (realign_cycles[index] == cycle) realign = 1'b1;
    end
  end

  // Sink: a scheduler with random backpressure that starts a waveform packet when allowed
  bit out_valid = 1'b0;
  logic [31:0] out_data;
  bit out_last = 1'b0;
  bit in_packet = 1'b0;
  bit out_ready = 1'b1;
  int ready_percent = 100;
  bit start_allowed = 1'b1;
  longint stall_from = -1;
  longint stall_to = -1;
  logic [31:0] received[$];
  int packets_received = 0;

  assign wave_ready = (!out_valid || out_ready) && wave_word.valid && (in_packet || start_allowed);
  assign wave_sent = out_valid && out_ready && out_last;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      in_packet <= 1'b0;
      out_ready <= 1'b1;
    end else begin
      if (wave_ready) begin
        out_valid <= 1'b1;
        out_data  <= wave_word.data;
        out_last  <= wave_word.last;
        in_packet <= !wave_word.last;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
      out_ready <= !(cycle + 1 >= stall_from && cycle + 1 <= stall_to) &&
          $urandom_range(0, 99) < ready_percent;
      if (in_packet && !wave_word.valid && (!out_valid || out_ready)) begin
        fail("waveform packet ran dry in the middle");
      end
    end
  end

  // Model
  model_state_e model_state;
  hdq_snap_cfg_t armed_cfg;
  hdq_snap_cfg_t cfg_next;
  longint fill_start;
  // Armings waiting for their fill starts, in order, each with the mode it took
  longint fill_pending_at[$];
  snap_mode_e fill_pending_mode[$];
  longint idle_pending_at;
  longint arm_at;
  bit arm_after_packet;
  int prescale_number;
  int sequence_next;
  record_t records[$];
  packet_t expected[$];
  longint force_periods[$];
  longint burst_periods[$];
  int burst_numbers[$];
  int captured_expected[longint];
  int missed_expected[longint];
  int captured_total = 0;
  int missed_total = 0;
  int seen_captured = 0;
  int seen_missed = 0;
  longint corrected_expected = 0;
  longint uncorrectable_expected = 0;
  longint corrected_seen = 0;
  longint uncorrectable_seen = 0;
  int accepted_by_source[3];
  int odd_starts = 0;
  int prescaled = 0;
  int flag_counts[7];
  int ready_checks = 0;
  int resets_in_packet = 0;

  function automatic void model_reset();
    model_state = MODEL_IDLE;
    armed_cfg = SNAP_CFG_RESET;
    fill_start = 0;
    fill_pending_at.delete();
    fill_pending_mode.delete();
    idle_pending_at = -1;
    arm_at = -1;
    arm_after_packet = 1'b0;
    prescale_number = 0;
    sequence_next = 0;
    records.delete();
    expected.delete();
    force_periods.delete();
    burst_periods.delete();
    burst_numbers.delete();
  endfunction

  function automatic int enabled_captures(hdq_snap_cfg_t cfg);
    int enabled;
    enabled = 0;
    for (int capture = 0; capture < Captures; capture++) enabled += int'(cfg.capture[capture].enable);
    return enabled;
  endfunction

  function automatic logic [31:0] status_of(record_t record, int capture);
    logic [31:0] status;
    int channel;
    int lane;
    longint low;
    longint high;
    longint window_end;
    channel = int'(record.cfg.capture[capture].channel);
    lane = channel / Slots;
    status = '0;
    window_end = record.last > record.decision ? record.last : record.decision;
    for (longint n = record.first; n <= window_end; n++) begin
      if (!sample_valid(lane, n)) status[2] = 1'b1;
    end
    low = port_of(record.first);
    high = port_of(window_end) + 3;
    if (!(pattern_to[lane] < low || pattern_from[lane] > high)) status[3] = 1'b1;
    foreach (realign_cycles[index]) begin
      if (port_period(realign_cycles[index]) >= record.first - 5 &&
          port_period(realign_cycles[index]) <= window_end + 4) status[4] = 1'b1;
    end
    foreach (takes[index]) begin
      if (takes[index].channel == channel) begin
        longint take_sample;
        // A take at sample m of slot s pulses in cycle M(m) + s + 18
        take_sample = port_period(takes[index].cycle - (channel % Slots) - TakeDelay);
        if (take_sample >= record.first - 5 && take_sample <= window_end - 1) status[5] = 1'b1;
      end
    end
    foreach (loads[index]) begin
      if (loads[index].period > record.first && loads[index].period <= window_end) status[6] = 1'b1;
    end
    return status;
  endfunction

  function automatic void expect_packet(packet_t packet, ref logic [31:0] words[$]);
    record_t record;
    int channel;
    int capture;
    int length;
    record = records[packet.record_index];
    capture = packet.capture;
    channel = int'(record.cfg.capture[capture].channel);
    length = int'(record.cfg.length);
    words.delete();
    words.push_back({1'b0, 2'd0, PACKET_WAVE, record.source, record.cfg.tap, 2'(capture),
                     4'(channel), 16'(record.sequence_number)});
    words.push_back({4'd0, 8'(record.number), 4'(record.trigger), record.reference_time[47:32]});
    words.push_back(record.reference_time[31:0]);
    words.push_back({5'd0, 11'(length), 6'd0, 10'(record.pre_used)});
    for (int index = 0; index < length / 2; index++) begin
      longint n;
      n = record.first + 2 * index;
      if (index == packet.double_word) begin
        words.push_back('0);
      end else begin
        words.push_back({sample_word(channel, n + 1, record.cfg.tap),
                         sample_word(channel, n, record.cfg.tap)});
      end
    end
    words.push_back(status_of(record, capture) | {30'd0, packet.double_word >= 0,
                                                   packet.single_word >= 0});
  endfunction

  function automatic void drop_held(bit keep_front);
    if (keep_front && expected.size() != 0) begin
      packet_t front;
      front = expected[0];
      expected.delete();
      expected.push_back(front);
    end else begin
      expected.delete();
    end
  endfunction

  function automatic void accept(longint decision, snap_source_e source, int trigger, int number,
                                 longint reference, longint qualify, int lag);
    record_t record;
    longint start;
    start = reference - longint'(armed_cfg.pre);
    record.pre_used = int'(armed_cfg.pre) + int'(start[0]);
    record.first = reference - record.pre_used;
    record.last = record.first + longint'(armed_cfg.length) - 1;
    record.sequence_number = sequence_next % 65536;
    record.source = source;
    record.trigger = trigger;
    record.number = number;
    record.cfg = armed_cfg;
    // The decision period's time less the distance back to the reference
    record.decision = decision;
    record.reference_time = time_of(decision) - 48'(decision - reference);
    record.offered = 1'b0;
    sequence_next++;
    captured_expected[decision]++;
    accepted_by_source[int'(source)]++;
    if (start[0]) odd_starts++;
    records.push_back(record);
    for (int capture = 0; capture < Captures; capture++) begin
      if (armed_cfg.capture[capture].enable) begin
        expected.push_back('{record_index: records.size() - 1, capture: capture, single_word: -1,
                             double_word: -1});
      end
    end
    model_state = MODEL_BUSY;
  endfunction

  // One kept candidate: accepted when armed and its record starts at or after the fill start
  function automatic void candidate(longint decision, snap_source_e source, int trigger,
                                    int number, longint reference, longint qualify, int lag);
    longint start;
    start = reference - longint'(armed_cfg.pre);
    start = start - (start & 1);
    if (model_state == MODEL_ARMED && start >= fill_start) begin
      accept(decision, source, trigger, number, reference, qualify, lag);
    end else begin
      missed_expected[decision]++;
    end
  endfunction

  function automatic void decide(longint decision);
    captured_expected[decision] = 0;
    missed_expected[decision] = 0;
    // A change of state in cycle X reaches the decisions of the periods with M(D) >= X + 1
    if (idle_pending_at >= 0 && decision >= idle_pending_at) begin
      idle_pending_at = -1;
      model_state = MODEL_IDLE;
    end
    while (fill_pending_at.size() != 0 && decision >= fill_pending_at[0]) begin
      fill_start = fill_pending_at.pop_front();
      drop_held(1'b0);
      prescale_number = 0;
      model_state = (fill_pending_mode.pop_front() == SNAP_OFF) ? MODEL_IDLE : MODEL_ARMED;
    end
    if (model_state == MODEL_IDLE) return;
    foreach (force_periods[index]) begin
      if (force_periods[index] == decision) begin
        candidate(decision, SOURCE_FORCE, 0, 0, decision, 0, 0);
        break;
      end
    end
    foreach (burst_periods[index]) begin
      if (burst_periods[index] + 1 == decision) begin
        candidate(decision, SOURCE_BURST, 0, burst_numbers[index], decision - 1, 0, 0);
      end
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      for (int slot = 0; slot < Slots; slot++) begin
        foreach (opens[index]) begin
          if (opens[index].qualify + SNAP_OPEN_DECISION == decision &&
              opens[index].channel == lane * Slots + slot &&
              armed_cfg.trig_mask[opens[index].channel]) begin
            prescale_number++;
            if (prescale_number % (armed_cfg.prescale == 0 ? 1 : int'(armed_cfg.prescale)) == 0)
            begin
              candidate(decision, SOURCE_OPEN, opens[index].channel, 0,
                        opens[index].qualify - opens[index].lag, opens[index].qualify,
                        opens[index].lag);
            end else begin
              prescaled++;
            end
          end
        end
      end
    end
  endfunction

  logic [31:0] packet_words[$];

  function automatic void packet_done();
    packet_t packet;
    logic [31:0] words[$];
    record_t record;
    packets_received++;
    if (expected.size() == 0) begin
      fail($sformatf("unexpected packet of %0d words, header %08x", received.size(), received[0]));
      return;
    end
    packet = expected.pop_front();
    expect_packet(packet, words);
    record = records[packet.record_index];
    if ($test$plusargs("verbose")) begin
      $display("cycle %0d: record %0d capture %0d source %0d first %0d last %0d status %08x",
               cycle, packet.record_index, packet.capture, record.source, record.first,
               record.last, received[received.size()-1]);
    end
    if (words.size() != received.size()) begin
      fail($sformatf("record %0d capture %0d: %0d words, expected %0d", packet.record_index,
                     packet.capture, received.size(), words.size()));
    end else begin
      int mismatches;
      mismatches = 0;
      foreach (words[index]) begin
        if (words[index] !== received[index]) begin
          mismatches++;
          if (mismatches <= 4) begin
            fail($sformatf("record %0d capture %0d word %0d: %08x, expected %08x",
                           packet.record_index, packet.capture, index, received[index],
                           words[index]));
          end
        end
      end
    end
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      if (words[words.size()-1][bit_index]) flag_counts[bit_index]++;
    end
    // The last packet of a record ends it
    if (expected.size() == 0 || expected[0].record_index != packet.record_index) begin
      if (arm_after_packet) begin
        arm_after_packet = 1'b0;
        arm_at = cycle + 1;
      end else if (record.cfg.mode == SNAP_CONTINUOUS) begin
        arm_at = cycle + 1;
      end else begin
        // Idle from the cycle after the last word, for the decisions with M(D) >= that + 1
        idle_pending_at = first_period_from(cycle + 2);
        if ($test$plusargs("trace")) $display("TRACE %0d model idle from period %0d", cycle, idle_pending_at);
      end
    end else if (arm_after_packet) begin
      arm_after_packet = 1'b0;
      arm_at = cycle + 1;
    end
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      bit on_stream;
      bit record_ended;
      cycle <= cycle + 1;
      on_stream = out_valid || in_packet;
      record_ended = 1'b0;

      // The decision of period D at its tap_start, M(D) + 3, sees the state before this cycle
      if (locked && cycle >= FirstPeriod + 3 && (cycle - FirstPeriod - 3) % 4 == 0) begin
        decide((cycle - FirstPeriod - 3) / 4);
      end

      // Stream
      if (out_valid && out_ready) begin
        received.push_back(out_data);
        if (out_last) begin
          record_ended = 1'b1;
          packet_done();
          received.delete();
        end
      end
      // The first packet of a record is offered from M(e) + 20 to M(e) + 40
      if (expected.size() != 0 && !records[expected[0].record_index].offered &&
          wave_word.valid) begin
        record_t record;
        longint window_end;
        record = records[expected[0].record_index];
        window_end = record.last > record.decision ? record.last : record.decision;
        records[expected[0].record_index].offered = 1'b1;
        if (cycle < port_of(window_end) + 20 || cycle > port_of(window_end) + 40) begin
          fail($sformatf("record %0d offered in cycle %0d, M(e) = %0d", expected[0].record_index,
                         cycle, port_of(window_end)));
        end
        ready_checks++;
      end
      if (snap_status.corrected) corrected_seen++;
      if (snap_status.uncorrectable) uncorrectable_seen++;

      // Commands act in the cycle after the write
      if (snap_cmd.arm || snap_cmd.abort_record) begin
        if ($test$plusargs("trace")) $display("TRACE %0d model command, on_stream %0d", cycle, on_stream);
        if (on_stream && record_ended) begin
          // The last word of a packet went in this cycle: the rest is dropped, one arming after it
          drop_held(1'b0);
          idle_pending_at = -1;
          arm_at = cycle + 1;
        end else if (on_stream) begin
          drop_held(1'b1);
          arm_after_packet = 1'b1;
        end else begin
          drop_held(1'b0);
          arm_at = cycle;
        end
      end
      if (arm_at == cycle) begin
        if ($test$plusargs("trace")) $display("TRACE %0d model arms, prescale %0d, fill start %0d", cycle, cfg_next.prescale, first_period_from(cycle + 1));
        armed_cfg = cfg_next;
        // A later arming with the same fill start takes its place
        if (fill_pending_at.size() != 0 &&
            fill_pending_at[$] == first_period_from(cycle + 1)) begin
          void'(fill_pending_at.pop_back());
          void'(fill_pending_mode.pop_back());
        end
        fill_pending_at.push_back(first_period_from(cycle + 1));
        fill_pending_mode.push_back(cfg_next.mode);
        arm_at = -1;
      end
      if (snap_cmd.force_record) force_periods.push_back(first_period_from(cycle + 1));
      if (burst_trigger.valid && armed_cfg.burst_source) begin
        burst_periods.push_back(port_period(cycle));
        burst_numbers.push_back(int'(burst_trigger.number));
      end

      // Counts of decision D leave the unit in cycle M(D) + 8
      if (locked && cycle >= FirstPeriod + StatusCycle && (cycle - FirstPeriod - StatusCycle) % 4 == 0)
      begin
        longint decision;
        decision = (cycle - FirstPeriod - StatusCycle) / 4;
        if (int'(snap_status.captured) != captured_expected[decision] ||
            int'(snap_status.missed) != missed_expected[decision]) begin
          fail($sformatf("decision %0d: %0d captured %0d missed, expected %0d and %0d", decision,
                         snap_status.captured, snap_status.missed, captured_expected[decision],
                         missed_expected[decision]));
        end
        captured_total += captured_expected[decision];
        missed_total += missed_expected[decision];
      end else if (snap_status.captured || snap_status.missed != '0) begin
        fail("counts outside their cycle");
      end
      if (snap_status.captured) seen_captured++;
      seen_missed += int'(snap_status.missed);
    end
  end

  // Stimulus
  function automatic longint period_now();
    return port_period(cycle);
  endfunction

  task automatic wait_cycles(longint count);
    repeat (count) @(negedge clk);
  endtask

  // Commands: the write completes in cycle w, and its pulse is in w + 1
  task automatic command(bit arm, bit force_record, bit abort_record);
    @(negedge clk);
    snap_cmd.arm = arm;
    snap_cmd.force_record = force_record;
    snap_cmd.abort_record = abort_record;
    if (force_record) note_decision(first_period_from(cycle + 1));
    @(negedge clk);
    snap_cmd = '0;
  endtask

  // A FORCE whose reference is a period of the given parity, at least a period ahead
  task automatic force_on(bit odd);
    forever begin
      @(negedge clk);
      if (first_period_from(cycle + 1) % 2 == longint'(odd)) break;
    end
    snap_cmd.force_record = 1'b1;
    note_decision(first_period_from(cycle + 1));
    @(negedge clk);
    snap_cmd = '0;
  endtask

  task automatic burst_pulse(int number);
    @(negedge clk);
    burst_trigger = '0;
    burst_trigger.valid = 1'b1;
    burst_trigger.number = BURST_NUMBER_WIDTH'(number);
    note_decision(port_period(cycle) + 1);
    @(negedge clk);
    burst_trigger = '0;
  endtask

  task automatic add_open(longint qualify, int channel, int lag);
    opens.push_back('{qualify: qualify, channel: channel, lag: lag});
    note_decision(qualify + SNAP_OPEN_DECISION);
  endtask

  // Latest decision period of a candidate the test has made
  longint last_decision = 0;

  function automatic void note_decision(longint decision);
    if (decision > last_decision) last_decision = decision;
  endfunction

  task automatic wait_quiet(longint limit);
    longint start;
    start = cycle;
    while (period_now() <= last_decision + 3) @(negedge clk);
    while (expected.size() != 0 || (model_state == MODEL_BUSY && idle_pending_at < 0) ||
           in_packet || out_valid || arm_at >= 0 || arm_after_packet) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail($sformatf("still %0d packets to come after %0d cycles", expected.size(), limit));
        expected.delete();
        model_state = MODEL_IDLE;
        break;
      end
    end
    wait_cycles(20);
  endtask

  // Settings as a COMMIT leaves them. Control holds a COMMIT that changes the prescale and
  // starts the unit's count in its setup phase, so the new settings come
  // SNAP_PRESCALE_HOLD_CYCLES + 2 cycles after the start pulse.
  task automatic commit(hdq_snap_cfg_t cfg);
    if (cfg.prescale != snap_cfg.prescale) begin
      @(negedge clk);
      snap_prescale = '{start: 1'b1, value: cfg.prescale};
      @(negedge clk);
      snap_prescale.start = 1'b0;
      repeat (SNAP_PRESCALE_HOLD_CYCLES + 1) @(negedge clk);
    end
    snap_cfg = cfg;
    cfg_next = cfg;
  endtask

  task automatic arm(hdq_snap_cfg_t cfg);
    commit(cfg);
    command(1'b1, 1'b0, 1'b0);
    wait_cycles(16);
  endtask

  function automatic hdq_snap_cfg_t base_cfg(snap_mode_e mode, snap_tap_e tap_used, int pre,
                                            int length);
    hdq_snap_cfg_t cfg;
    cfg = SNAP_CFG_RESET;
    cfg.mode = mode;
    cfg.tap = tap_used;
    cfg.pre = SNAP_PRE_WIDTH'(pre);
    cfg.length = SNAP_LENGTH_WIDTH'(length);
    cfg.prescale = 16'd1;
    // Two capture channels on slot 1 of different lanes, one on a third lane, one repeated
    cfg.capture[0] = '{enable: 1'b1, channel: 4'd5};
    cfg.capture[1] = '{enable: 1'b1, channel: 4'd13};
    cfg.capture[2] = '{enable: 1'b1, channel: 4'd2};
    cfg.capture[3] = '{enable: 1'b1, channel: 4'd5};
    return cfg;
  endfunction

  // Upsets of ring words of the frozen record, before its readout reaches them
  task automatic upset_record(int record_index);
    record_t record;
    int packet_number;
    int sample_words;
    record = records[record_index];
    sample_words = int'(record.cfg.length) / 2;
    packet_number = 0;
    foreach (expected[index]) begin
      if (expected[index].record_index == record_index) begin
        int word;
        int address;
        int flip_a;
        int flip_b;
        // Words 0 to 3 of the first packet may already be read
        word = (packet_number == 0) ? 4 + $urandom_range(0, sample_words - 5) :
            $urandom_range(0, sample_words - 1);
        address = expected[index].capture * RegionWords +
            int'(((record.first >> 1) + word) % RegionWords);
        flip_a = $urandom_range(0, CodeWidth - 1);
        if (packet_number % 2 == 0) begin
          u_dut.u_ram.mem[address][flip_a] = !u_dut.u_ram.mem[address][flip_a];
          expected[index].single_word = word;
          corrected_expected++;
        end else begin
          flip_b = (flip_a + 1 + $urandom_range(0, CodeWidth - 2)) % CodeWidth;
          u_dut.u_ram.mem[address][flip_a] = !u_dut.u_ram.mem[address][flip_a];
          u_dut.u_ram.mem[address][flip_b] = !u_dut.u_ram.mem[address][flip_b];
          expected[index].double_word = word;
          uncorrectable_expected++;
        end
        packet_number++;
      end
    end
  endtask

  // Reset in the middle of a packet: the packet is cut, everything of the unit restarts and
  // the cycle count, and with it the time base, starts again
  task automatic reset_unit();
    @(negedge clk);
    rst_n = 1'b0;
    locked = 1'b0;
    opens.delete();
    takes.delete();
    realign_cycles.delete();
    loads.delete();
    received.delete();
    last_decision = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      invalid_from[lane] = -10;
      invalid_to[lane] = -10;
      pattern_from[lane] = -10;
      pattern_to[lane] = -10;
    end
    model_reset();
    snap_cfg = SNAP_CFG_RESET;
    cfg_next = SNAP_CFG_RESET;
    snap_prescale = '{start: 1'b0, value: SNAP_CFG_RESET.prescale};
    captured_expected.delete();
    missed_expected.delete();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    locked = 1'b1;
    wait_cycles(40);
  endtask

  // End of a case: the counters against the expected counts, then the summary
  task automatic check_counts();
    wait_cycles(200);
    if (seen_captured != captured_total) fail("captured count mismatch");
    if (seen_missed != missed_total) fail("missed count mismatch");
  endtask

  task automatic report_and_finish();
    $display("records %0d, packets %0d, captured %0d, missed %0d, prescaled %0d, odd starts %0d",
             accepted_by_source[0] + accepted_by_source[1] + accepted_by_source[2],
             packets_received, captured_total, missed_total, prescaled, odd_starts);
    $display("ring errors found: %0d corrected, %0d uncorrectable; %0d records offered in time",
             corrected_seen, uncorrectable_seen, ready_checks);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  endtask

  task automatic wait_frozen(longint limit);
    longint start;
    start = cycle;
    while (!snap_status.ready) begin
      @(negedge clk);
      if (cycle - start > limit) begin
        fail("no freeze");
        break;
      end
    end
  endtask

  initial begin
    int seed;
    hdq_snap_cfg_t cfg;
    longint q;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    snap_cfg = SNAP_CFG_RESET;
    cfg_next = SNAP_CFG_RESET;
    snap_prescale = '{start: 1'b0, value: SNAP_CFG_RESET.prescale};
    snap_cmd = '0;
    burst_trigger = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      invalid_from[lane] = -10;
      invalid_to[lane] = -10;
      pattern_from[lane] = -10;
      pattern_to[lane] = -10;
    end
    model_reset();
    ready_percent = 100;

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    locked = 1'b1;
    wait_cycles(40);

    // One case of a probe unit in place of the full sequence, chosen by its file list
`ifdef SNAP_CASE_ARM_DECISION
    // An ARM with a new prescale during the decision of a period
    // An ARM that raises the prescale from 1 to 65535 in the cycles that decide period D.
    // D's decision starts before the arming, so both opens on lane 3 are kept under the old
    // prescale, and one is accepted and the other missed.
    for (int offset = 4; offset <= 6; offset++) begin
      longint arm_cycle;
      cfg = base_cfg(SNAP_CONTINUOUS, TAP_RAW, 0, 2);
      cfg.trig_mask = 16'hffff;
      arm(cfg);
      wait_cycles(100);
      cfg.prescale = 16'd65535;
      commit(cfg);
      q = period_now() + 4;
      add_open(q, 12, 0);
      add_open(q, 13, 0);
      arm_cycle = port_of(q + SNAP_OPEN_DECISION) + offset;
      while (cycle != arm_cycle - 1) @(negedge clk);
      command(1'b1, 1'b0, 1'b0);
      wait_quiet(5_000);
    end

    check_counts();

    report_and_finish();
  end
`elsif SNAP_CASE_PRESCALE_RANDOM
    // Random armings, prescale commits and dense opens against the model's numbering
    begin
      int rounds;
      int changes;
      longint horizon;
      if (!$value$plusargs("rounds=%d", rounds)) rounds = 400;
      changes = 0;
      cfg = base_cfg(SNAP_CONTINUOUS, TAP_RAW, 0, 2);
      for (int capture = 1; capture < Captures; capture++) cfg.capture[capture].enable = 1'b0;
      cfg.trig_mask = 16'hffff;
      cfg.prescale = 16'd2;
      ready_percent = 60;
      arm(cfg);
      horizon = period_now() + 4;
      for (int round = 0; round < rounds; round++) begin
        int action;
        // Opens for the coming periods, up to all four slots of a lane in one period
        while (horizon < period_now() + 80) begin
          for (int channel = 0; channel < Channels; channel++) begin
            if ($urandom_range(0, 99) < ((horizon / 200) % 2 == 0 ? 25 : 3))
              add_open(horizon, channel, $urandom_range(0, 3));
          end
          horizon++;
        end
        wait_cycles($urandom_range(1, 60));
        action = $urandom_range(0, 99);
        if (action < 45) begin
          // New active prescale, as a COMMIT makes it
          cfg.prescale = ($urandom_range(0, 9) == 0) ? 16'($urandom_range(6, 40)) :
              16'($urandom_range(1, 5));
          cfg.mode = ($urandom_range(0, 9) == 0) ? SNAP_SINGLE : SNAP_CONTINUOUS;
          cfg.trig_mask = ($urandom_range(0, 3) == 0) ? 16'($urandom()) : 16'hffff;
          commit(cfg);
          changes++;
        end else if (action < 70) begin
          command(1'b1, 1'b0, 1'b0);
        end else if (action < 85) begin
          // A new prescale just after a fill start
          command(1'b1, 1'b0, 1'b0);
          while (!u_dut.u_record.fill_now) @(negedge clk);
          wait_cycles($urandom_range(0, 12));
          cfg.prescale = 16'($urandom_range(1, 12));
          commit(cfg);
          changes++;
          if ($urandom_range(0, 1)) begin
            wait_cycles($urandom_range(0, 6));
            command(1'b1, 1'b0, 1'b0);
          end
        end else begin
          // Two armings a few cycles apart, with a new prescale between them
          command(1'b1, 1'b0, 1'b0);
          cfg.prescale = 16'($urandom_range(1, 5));
          commit(cfg);
          changes++;
          wait_cycles($urandom_range(0, 8));
          command(1'b0, 1'b0, 1'b1);
        end
      end
      cfg.mode = SNAP_OFF;
      snap_cfg = cfg;
      cfg_next = cfg;
      wait_cycles(4 * 100);
      command(1'b1, 1'b0, 1'b0);
      wait_quiet(20_000);
      $display("prescale changes %0d", changes);
      check_counts();
      report_and_finish();
    end
  end

`elsif SNAP_CASE_FLAG_AGE
    // Record flags of a record whose packets wait on the sink
    // Record flags read out long after the window: an invalid lane, a take and test pattern
    // inside the record, then the sink holds the first packet back for 3,000 sample periods
    for (int hold = 0; hold < 2; hold++) begin
      cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 50, 200);
      arm(cfg);
      wait_cycles(800);
      invalid_from[3] = period_now() + 10;
      invalid_to[3] = period_now() + 14;
      pattern_from[0] = cycle + 80;
      pattern_to[0] = cycle + 90;
      takes.push_back('{cycle: cycle + 150, channel: 13});
      start_allowed = 1'b0;
      force_on(1'b0);
      wait_frozen(5_000);
      wait_cycles(hold ? 12_000 : 10);
      start_allowed = 1'b1;
      wait_quiet(20_000);
    end
    check_counts();

    report_and_finish();
  end
`elsif SNAP_CASE_REALIGN_REARM
    // A REALIGN just before a CONTINUOUS rearm
    // A REALIGN while the last packet of a CONTINUOUS record is on the stream, then a FORCE
    // just after the rearm. The next record starts within five periods of the REALIGN.
    ready_percent = 100;
    for (int lead = 0; lead < 4; lead++) begin
      cfg = base_cfg(SNAP_CONTINUOUS, TAP_RAW, 0, 8);
      arm(cfg);
      wait_cycles(100);
      force_on(1'b0);
      while (!(expected.size() == 1 && in_packet)) @(negedge clk);
      realign_cycles.push_back(cycle + 1 + lead);
      while (expected.size() != 0) @(negedge clk);
      force_on(1'b0);
      wait_quiet(5_000);
      snap_cfg.mode = SNAP_OFF;
      cfg_next = snap_cfg;
      arm(snap_cfg);
      wait_quiet(5_000);
    end
    check_counts();

    report_and_finish();
  end
`elsif SNAP_CASE_ARM_QUEUE
    // Armings a period apart, and a new prescale for the decision before a fill start
    // An ARM with a FORCE, then an ARM or ABORT in the cycles around the FORCE's period r.
    // Period r is the first arming's fill start, so the FORCE's record would start before it
    // and is missed. A FORCE after both fill starts then takes the next sequence number.
    for (int second = 0; second < 16; second++) begin
      longint reference;
      longint first_pulse;
      longint second_pulse;
      cfg = base_cfg(SNAP_CONTINUOUS, TAP_RAW, 16, 64);
      for (int capture = 1; capture < Captures; capture++) cfg.capture[capture].enable = 1'b0;
      arm(cfg);
      wait_cycles(4 * 200);
      reference = period_now() + 3;
      first_pulse = port_of(reference) - 1 - (second % 4);
      second_pulse = port_of(reference) + (second / 4);
      while (cycle != first_pulse) @(negedge clk);
      snap_cmd = '{arm: 1'b1, force_record: 1'b1, abort_record: 1'b0};
      note_decision(first_period_from(cycle + 1));
      @(negedge clk);
      snap_cmd = '0;
      while (cycle < second_pulse) @(negedge clk);
      snap_cmd = '{arm: second % 2 == 0, force_record: 1'b0, abort_record: second % 2 == 1};
      @(negedge clk);
      snap_cmd = '0;
      wait_cycles(4 * 40);
      force_on(1'b0);
      wait_quiet(5_000);
    end

    // A commit of prescale 2 or 3 and a wider trigger mask while a record fills, and an ARM
    // in one of the four cycles from M(D), D being the period that decides the next open. D
    // still counts from the earlier fill start, where the open is number 2. An ARM in the
    // first three cycles brings the new mask and prescale to D, one in M(D) + 3 does not.
    for (int trial = 0; trial < 8; trial++) begin
      longint first_open;
      longint decision;
      cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 16, 200);
      for (int capture = 1; capture < Captures; capture++) cfg.capture[capture].enable = 1'b0;
      cfg.trig_mask = 16'h0002;
      arm(cfg);
      wait_cycles(4 * 40);
      first_open = period_now() + 4;
      add_open(first_open, 1, 2);
      wait_cycles(4 * 20);
      cfg.trig_mask = 16'h0006;
      cfg.prescale = 16'(2 + trial / 4);
      commit(cfg);
      add_open(first_open + 60, (trial % 4 == 3) ? 1 : 2, 2);
      decision = first_open + 60 + SNAP_OPEN_DECISION;
      while (cycle != port_of(decision) + (trial % 4)) @(negedge clk);
      snap_cmd = '{arm: 1'b1, force_record: 1'b0, abort_record: 1'b0};
      @(negedge clk);
      snap_cmd = '0;
      wait_cycles(4 * 40);
      force_on(1'b0);
      wait_quiet(5_000);
    end

    check_counts();
    if (prescaled == 0) fail("no prescaled candidate");

    report_and_finish();
  end
`elsif SNAP_CASE_PRESCALE_COMMIT
    // A new prescale after more opens than it, for the decision before a fill start
    // Opens under a large prescale, none of them kept, then a COMMIT of a smaller one and an
    // ARM in one of the four cycles from M(D). D numbers its opens from the earlier fill start,
    // and an ARM in the first three cycles judges them with the new prescale. Some trials
    // commit while the opens are still decided, and some arm just before the COMMIT, so that
    // the fill start falls in its hold.
    for (int trial = 0; trial < 32; trial++) begin
      int opens_before;
      int old_prescale;
      int new_prescale;
      longint first;
      longint last;
      longint decision;
      cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 16, 200);
      for (int capture = 1; capture < Captures; capture++) cfg.capture[capture].enable = 1'b0;
      cfg.trig_mask = 16'hffff;
      old_prescale = (trial < 4) ? 5 : $urandom_range(1000, 40);
      if (trial < 4) new_prescale = 2;
      else if (trial % 5 == 0) new_prescale = $urandom_range(65535, 1000);
      else new_prescale = $urandom_range(12, 2);
      cfg.prescale = 16'(old_prescale);
      arm(cfg);
      wait_cycles(4 * 10);
      opens_before = (trial < 4) ? 3 : $urandom_range(old_prescale - 1, old_prescale / 2);
      first = period_now() + 4;
      for (int index = 0; index < opens_before; index++) begin
        add_open(first + index / 16, index % 16, index % 3);
      end
      // Half the trials commit once the opens are decided
      last = first + (opens_before - 1) / 16;
      if (trial % 2 == 0) begin
        while (period_now() <= last + SNAP_OPEN_DECISION + 2) @(negedge clk);
      end
      if (trial % 8 == 3) command(1'b1, 1'b0, 1'b0);
      // A quarter of the trials, among those that commit after their opens are decided, keep
      // opens coming through the hold, so that some are counted in the cycles that take and
      // combine the remainder
      if (trial % 4 == 2) begin
        first = period_now() + 4;
        if (first <= last) first = last + 1;
        for (longint period = first; period < first + 20; period++) begin
          for (int channel = 0; channel < 16; channel++) begin
            if ($urandom_range(1) == 1) add_open(period, channel, $urandom_range(2));
          end
        end
        last = first + 19;
      end
      cfg.prescale = 16'(new_prescale);
      commit(cfg);
      // D's opens, up to one on every channel, after the last of the others
      first = period_now() + 4;
      if (first <= last) first = last + 1;
      for (int channel = 0; channel < 16; channel++) begin
        if (channel < 4 || $urandom_range(1) == 1) add_open(first, channel, 0);
      end
      decision = first + SNAP_OPEN_DECISION;
      while (cycle != port_of(decision) + (trial % 4)) @(negedge clk);
      snap_cmd = '{arm: 1'b1, force_record: 1'b0, abort_record: 1'b0};
      @(negedge clk);
      snap_cmd = '0;
      wait_quiet(20_000);
    end

    check_counts();
    if (prescaled == 0) fail("no prescaled candidate");
    if (accepted_by_source[int'(SOURCE_OPEN)] < 8) fail("too few opens accepted");

    report_and_finish();
  end
`else
    // FORCE records on RAW at even and odd references, PRE 0 and LENGTH 1,024. The first
    // FORCE comes in the same write as the ARM, so it is accepted only on an even reference.
    ready_percent = 70;
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 0, 1024);
    commit(cfg);
    command(1'b1, 1'b1, 1'b0);
    wait_cycles(2000);
    wait_quiet(20_000);
    wait_cycles(100);
    command(1'b0, 1'b1, 1'b0);
    wait_cycles(200);
    arm(cfg);
    wait_cycles(300);
    force_on(1'b0);
    wait_quiet(20_000);
    arm(cfg);
    wait_cycles(600);
    force_on(1'b1);
    wait_quiet(20_000);

    // ARM and FORCE in one write at each of eight phases: with PRE 0 the record is accepted
    // exactly when the FORCE's reference, the fill start, is even
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 0, 4);
    cfg.capture[1].enable = 1'b0;
    cfg.capture[3].enable = 1'b0;
    for (int phase = 0; phase < 8; phase++) begin
      commit(cfg);
      @(negedge clk);
      while (cycle % 8 != phase) @(negedge clk);
      snap_cmd.arm = 1'b1;
      snap_cmd.force_record = 1'b1;
      note_decision(first_period_from(cycle + 1));
      @(negedge clk);
      snap_cmd = '0;
      wait_quiet(5_000);
    end

    // PRE 512 of LENGTH 1,024 at both parities, and PRE 1 of LENGTH 2
    cfg = base_cfg(SNAP_SINGLE, TAP_BASELINE_SUB, 512, 1024);
    arm(cfg);
    wait_cycles(2200);
    force_on(1'b1);
    wait_cycles(10);
    force_on(1'b0);
    wait_quiet(20_000);
    arm(cfg);
    wait_cycles(2200);
    force_on(1'b0);
    wait_quiet(20_000);
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 1, 2);
    arm(cfg);
    wait_cycles(100);
    force_on(1'b1);
    wait_quiet(5_000);

    // Opens on the late taps, PRE 0 and 512, LENGTH 2 and 1,024, odd and even references
    cfg = base_cfg(SNAP_SINGLE, TAP_SHAPED, 0, 2);
    cfg.trig_mask = 16'h2024;
    arm(cfg);
    wait_cycles(200);
    q = period_now() + 4;
    add_open(q, 13, 11);
    wait_quiet(5_000);
    arm(cfg);
    wait_cycles(200);
    q = period_now() + 4;
    add_open(q, 5, 0);
    add_open(q, 2, 6);
    wait_quiet(5_000);
    cfg = base_cfg(SNAP_SINGLE, TAP_FAST, 512, 1024);
    cfg.trig_mask = 16'h2024;
    arm(cfg);
    wait_cycles(4 * 800);
    q = period_now() + 4;
    add_open(q, 5, 254);
    wait_quiet(20_000);
    arm(cfg);
    wait_cycles(4 * 800);
    q = period_now() + 4;
    add_open(q, 2, 3);
    wait_quiet(20_000);

    // Prescale 3 in CONTINUOUS mode with short records: several opens a period, in slot order
    cfg = base_cfg(SNAP_CONTINUOUS, TAP_RAW, 1, 4);
    cfg.trig_mask = 16'hffff;
    cfg.prescale = 16'd3;
    cfg.capture[1].enable = 1'b0;
    cfg.capture[3].enable = 1'b0;
    arm(cfg);
    wait_cycles(400);
    q = period_now() + 4;
    for (int step = 0; step < 12; step++) begin
      add_open(q + 3 * step, (5 * step) % 16, 11);
      add_open(q + 3 * step, (5 * step + 6) % 16, 2);
      if (step % 3 == 0) add_open(q + 3 * step, (5 * step + 11) % 16, 0);
    end
    wait_cycles(4 * 200);
    snap_cfg.mode = SNAP_OFF;
    cfg_next = snap_cfg;
    wait_cycles(4 * 40);
    wait_quiet(10_000);

    // Prescale 2, 3 and 5, and 0, which the unit takes as 1
    for (int divisor = 0; divisor <= 5; divisor++) begin
      if (divisor == 1 || divisor == 4) continue;
      cfg = base_cfg(SNAP_CONTINUOUS, TAP_BASELINE_SUB, 0, 2);
      cfg.trig_mask = 16'hffff;
      cfg.prescale = 16'(divisor);
      arm(cfg);
      wait_cycles(100);
      q = period_now() + 4;
      // Up to four opens of one lane in a period, so several reach the prescale count in one
      // cycle of the decision
      for (int step = 0; step < 40; step++) begin
        for (int slot = 0; slot <= step % 4; slot++) begin
          add_open(q + 2 * step, 4 * ((step / 4) % 4) + slot, step % 3);
        end
      end
      wait_cycles(4 * 100);
      snap_cfg.mode = SNAP_OFF;
      cfg_next = snap_cfg;
      wait_quiet(10_000);
    end

    // TIME_SET loads at the first sample of a record, which is not flagged, and one after it.
    // The reference time is taken from the loaded count.
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 0, 4);
    cfg.trig_mask = 16'h0004;
    for (int after = 0; after < 2; after++) begin
      arm(cfg);
      wait_cycles(100);
      q = period_now() + 6;
      q = q + (q & 1);
      add_open(q, 2, 0);
      loads.push_back('{period: q + after, value: 48'h0000_8000_0000 + 48'(after)});
      wait_quiet(10_000);
    end

    // Burst trigger as a source, and a FORCE while the record fills
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 100, 400);
    cfg.burst_source = 1'b1;
    arm(cfg);
    wait_cycles(800);
    burst_pulse(8'h5a);
    wait_cycles(600);
    // Two pulses in one sample period: the second is missed, and then a FORCE while filling
    force_on(1'b0);
    wait_quiet(20_000);
    arm(cfg);
    wait_cycles(800);
    @(negedge clk);
    while (cycle % 4 != 1) @(negedge clk);
    burst_trigger = '{valid: 1'b1, number: 8'h11, default: '0};
    note_decision(port_period(cycle) + 1);
    @(negedge clk);
    burst_trigger = '0;
    @(negedge clk);
    burst_trigger = '{valid: 1'b1, number: 8'h22, default: '0};
    @(negedge clk);
    burst_trigger = '0;
    wait_cycles(40);
    command(1'b0, 1'b1, 1'b0);
    wait_quiet(20_000);

    // Upsets in the frozen record, found and flagged as the packets go out
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 64, 256);
    arm(cfg);
    wait_cycles(800);
    start_allowed = 1'b0;
    force_on(1'b0);
    wait_frozen(5_000);
    wait_cycles(10);
    upset_record(records.size() - 1);
    start_allowed = 1'b1;
    wait_quiet(20_000);

    // ABORT while packet 0 of a 1,024-sample record is stalled on the stream, then ARM while
    // packet 0 of the next record goes out. The packet on the stream completes, the rest are
    // dropped, and the unit arms after its last word.
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 256, 1024);
    arm(cfg);
    wait_cycles(4 * 600);
    force_on(1'b1);
    while (!in_packet) @(negedge clk);
    wait_cycles(40);
    stall_from = cycle;
    stall_to = cycle + 45_000;
    wait_cycles(100);
    command(1'b0, 1'b0, 1'b1);
    wait_cycles(45_000);
    wait_cycles(4 * 600);
    force_on(1'b0);
    while (!in_packet) @(negedge clk);
    ready_percent = 40;
    wait_cycles(200);
    command(1'b1, 1'b0, 1'b0);
    wait_cycles(4 * 600);
    force_on(1'b1);
    wait_quiet(40_000);
    ready_percent = 70;

    // ABORT of a frozen record whose first packet is not on the stream yet
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 10, 100);
    arm(cfg);
    wait_cycles(400);
    start_allowed = 1'b0;
    force_on(1'b0);
    wait_frozen(5_000);
    wait_cycles(30);
    command(1'b0, 1'b0, 1'b1);
    start_allowed = 1'b1;
    wait_cycles(400);
    force_on(1'b1);
    wait_quiet(20_000);

    // Record flags: an invalid lane inside one record, test pattern, REALIGN, a take, TIME_SET
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 50, 200);
    arm(cfg);
    wait_cycles(800);
    invalid_from[3] = period_now() + 10;
    invalid_to[3] = period_now() + 14;
    pattern_from[0] = cycle + 80;
    pattern_to[0] = cycle + 90;
    realign_cycles.push_back(cycle + 120);
    takes.push_back('{cycle: cycle + 150, channel: 13});
    loads.push_back('{period: period_now() + 40, value: 48'h1234_0000_0000});
    force_on(1'b0);
    wait_quiet(20_000);

    // Reset while a packet is on the stream, then a record right after it
    cfg = base_cfg(SNAP_SINGLE, TAP_RAW, 20, 600);
    arm(cfg);
    wait_cycles(400);
    force_on(1'b0);
    while (!in_packet) @(negedge clk);
    wait_cycles(100);
    resets_in_packet += int'(in_packet);
    reset_unit();
    arm(cfg);
    wait_cycles(400);
    force_on(1'b1);
    wait_quiet(20_000);

    wait_cycles(200);
    if (resets_in_packet == 0) fail("no reset while a packet was on the stream");
    if (seen_captured != captured_total) fail("captured count mismatch");
    if (seen_missed != missed_total) fail("missed count mismatch");
    if (corrected_seen != corrected_expected || uncorrectable_seen != uncorrectable_expected)
      fail($sformatf("ring errors %0d corrected %0d uncorrectable, expected %0d and %0d",
                     corrected_seen, uncorrectable_seen, corrected_expected,
                     uncorrectable_expected));
    if (accepted_by_source[0] == 0 || accepted_by_source[1] == 0 || accepted_by_source[2] == 0)
      fail("a source without an accepted record");
    if (odd_starts == 0) fail("no odd start");
    if (prescaled == 0) fail("no prescaled candidate");
    if (missed_total == 0) fail("no missed candidate");
    if (ready_checks < 20) fail($sformatf("only %0d records offered", ready_checks));
    for (int bit_index = 0; bit_index < 7; bit_index++) begin
      if (flag_counts[bit_index] == 0) fail($sformatf("status bit %0d never set", bit_index));
    end

    report_and_finish();
  end
`endif

  // Watchdog
  initial begin
    #(2 * 2_000_000);
    $fatal(1, "watchdog: the test did not end in 2,000,000 cycles");
  end

endmodule
