// Unit testbench of the energy spectra against a behavioural model of the specification
module tb;
  import hdq_pkg::*;

  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned Slots = NUM_SLOTS;
  localparam int unsigned Channels = NUM_CHANNELS;
  localparam int unsigned Bins = SPEC_BINS;
  localparam int unsigned PacketWords = SPEC_PACKET_WORDS;
  localparam int unsigned CodeWidth = SPEC_CODE_WIDTH;
  localparam int unsigned BankWords = Slots * Bins;

  // A short millisecond keeps the run small: the unit only sees ms_tick
  localparam int unsigned MsSamples = 1000;
  localparam longint ClearCycles = 2052;
  localparam longint SnapshotDelay = 20;
  localparam longint SwapDelay = 34;
  localparam longint TakeDelay = 15;
  localparam longint FirstWordDelay = 21;
  localparam longint Forever = 64'h7fff_ffff_ffff_ffff;
  localparam longint unsigned CountMax = 64'hffff_ffff;
  // Slot s reports of report point R reach the port at M(R) + s + 32, and M(R) is
  // three cycles before the period's sample_start
  localparam int unsigned ReportPhase = 29;

  typedef enum int {
    MODEL_OFF,
    MODEL_ARMING,
    MODEL_OPEN
  } model_state_e;

  logic                                               clk = 1'b0;
  logic                                               rst_n = 1'b0;

  hdq_spec_cfg_t                                      spec_cfg;
  hdq_time_t                                          time_code;
  logic                                               ms_tick;
  hdq_report_t      [   Lanes-1:0]                    report;
  logic             [Channels-1:0][COUNTER_WIDTH-1:0] live_count;
  logic             [Channels-1:0]                    settings_take;
  hdq_word_t                                          spec_word;
  logic                                               spec_ready;
  logic                                               spec_sent;
  hdq_spec_status_t                                   spec_status;

  always #1 clk = !clk;

  hdq_spectra u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .spec_cfg     (spec_cfg),
      .time_code    (time_code),
      .ms_tick      (ms_tick),
      .report       (report),
      .live_count   (live_count),
      .settings_take(settings_take),
      .spec_word    (spec_word),
      .spec_ready   (spec_ready),
      .spec_sent    (spec_sent),
      .spec_status  (spec_status)
  );

  int errors = 0;
  longint cycle = 0;

  function automatic void fail(string message);
    errors++;
    $error("cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  // SECDED code of a 32-bit count, written out from the specification's code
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

  // Stimulus controls
  int report_gap = 200;
  int port_percent = 90;
  int take_percent = 90;
  int take_rate = 0;
  bit flips_on = 1'b0;
  bit in_reset = 1'b1;
  // The scenario asks, and the clock loop applies at its next cycle
  bit reset_request = 1'b1;
  hdq_spec_cfg_t cfg_request = SYS_CFG_RESET.spec;

  // Time base of the testbench
  longint lock_cycle = 40;
  longint sample_index = -1;
  logic [TIME_WIDTH-1:0] sample_count = 48'h0000_7fff_fff0;
  longint time_load_at = -1;
  logic [TIME_WIDTH-1:0] time_load_value;

  // Model state
  model_state_e model_state;
  int model_bank;
  int model_last_bank;
  longint armed_from;
  longint busy_until[2];
  int ms_count;
  int sequence_next;
  logic [Channels-1:0] open_mask;
  hdq_spec_bin_cfg_t [Channels-1:0] open_map;
  int open_period;
  logic [TIME_WIDTH-1:0] open_start;
  logic [15:0] open_sequence;
  longint open_sample;
  logic [31:0] open_live[Channels];
  bit open_settings[Channels];
  bit open_uncorrectable[Channels];
  bit open_extended;
  longint unsigned open_bins[Channels][Bins];
  int open_flip[Channels][Bins];

  // Boundary in flight
  longint tick_at = -1;
  longint boundary_sample;
  bit boundary_time_wanted = 1'b0;
  logic [TIME_WIDTH-1:0] boundary_time;
  logic [31:0] boundary_live[Channels];

  // Reports and takes waiting for their admission cycle
  hdq_report_t [Lanes-1:0] report_last;
  logic [Channels-1:0] take_history[$];
  longint next_report[Channels];
  longint last_report[Channels];

  // Readouts: expected words, packets left and the bank of each closed integration
  logic [31:0] expected_words[$];
  int readout_packets[$];
  int readout_bank[$];
  longint first_word_at[$];

  // Sink
  bit out_valid = 1'b0;
  bit out_last = 1'b0;
  bit in_packet = 1'b0;
  int word_in_packet = 0;
  bit valid_last = 1'b0;

  // Results and cover counts
  longint expected_corrected = 0;
  longint expected_uncorrectable = 0;
  longint seen_corrected = 0;
  longint seen_uncorrectable = 0;
  int expected_overruns = 0;
  int seen_overruns = 0;
  int closes = 0;
  int packets_checked = 0;
  int accumulate_corrected = 0;
  int accumulate_uncorrectable = 0;
  int readout_corrected = 0;
  int readout_uncorrectable = 0;
  int held_across_swap = 0;
  int seen_extended = 0;
  int seen_uncorrectable_flag = 0;
  int seen_settings_flag = 0;
  int empty_mask_closes = 0;
  int saturated_bins = 0;
  int reenable_in_readout = 0;
  int reset_in_readout = 0;
  int reports_counted = 0;
  longint last_swap = -1000;
  longint last_counted = -1000;
  bit open_before = 1'b0;
  bit open_before_last = 1'b0;

  function automatic int bin_of(int channel, hdq_event_t event_data);
    int energy;
    int offset;
    int scaled;
    if (event_data.event_class == CLASS_ULTRAWIDE) return Bins - 2;
    if (event_data.event_class == CLASS_SATURATED) return Bins - 1;
    energy = int'(event_data.payload[15:0]);
    offset = int'(open_map[channel].offset);
    if (energy < offset) return 0;
    scaled = (energy - offset) >> open_map[channel].shift;
    if (scaled >= Bins - 4) return Bins - 3;
    return 1 + scaled;
  endfunction

  function automatic void model_reset();
    model_state = MODEL_OFF;
    model_bank = 0;
    model_last_bank = 1;
    busy_until[0] = 0;
    busy_until[1] = 0;
    sequence_next = 0;
    ms_count = 0;
    tick_at = -1;
    boundary_time_wanted = 1'b0;
    expected_words.delete();
    readout_packets.delete();
    readout_bank.delete();
    first_word_at.delete();
    take_history.delete();
    report_last = '0;
    out_valid = 1'b0;
    in_packet = 1'b0;
    word_in_packet = 0;
  endfunction

  function automatic void model_open(int bank);
    model_state = MODEL_OPEN;
    model_bank = bank;
    open_mask = spec_cfg.mask;
    open_map = spec_cfg.bin_map;
    open_period = int'(spec_cfg.period_ms);
    open_start = boundary_time;
    open_sequence = 16'(sequence_next);
    sequence_next++;
    open_sample = boundary_sample;
    open_extended = 1'b0;
    ms_count = 0;
    for (int channel = 0; channel < Channels; channel++) begin
      open_live[channel] = boundary_live[channel];
      open_settings[channel] = 1'b0;
      open_uncorrectable[channel] = 1'b0;
      for (int bin = 0; bin < Bins; bin++) begin
        open_bins[channel][bin] = 0;
        open_flip[channel][bin] = 0;
      end
    end
  endfunction

  function automatic void model_close();
    int packets;
    longint length;
    packets = 0;
    length  = boundary_sample - open_sample;
    if (length > longint'(CountMax)) length = longint'(CountMax);
    for (int channel = 0; channel < Channels; channel++) begin
      bit double_found;
      if (!open_mask[channel]) continue;
      packets++;
      double_found = 1'b0;
      expected_words.push_back({1'b0, 2'd0, 3'(PACKET_SPEC), 6'd0, 4'(channel), open_start[47:32]});
      expected_words.push_back(open_start[31:0]);
      expected_words.push_back(32'(length));
      expected_words.push_back(boundary_live[channel] - open_live[channel]);
      for (int bin = 0; bin < Bins; bin++) begin
        if (open_flip[channel][bin] == 2) begin
          expected_words.push_back(32'd0);
          double_found = 1'b1;
          expected_uncorrectable++;
          readout_uncorrectable++;
        end else begin
          expected_words.push_back(32'(open_bins[channel][bin]));
          if (open_flip[channel][bin] == 1) begin
            expected_corrected++;
            readout_corrected++;
          end
        end
      end
      expected_words.push_back({
                               open_sequence,
                               13'd0,
                               open_extended,
                               open_uncorrectable[channel] || double_found,
                               open_settings[channel]
                               });
    end
    closes++;
    last_swap = cycle;
    // Reports admitted in the last cycles before the swap are still on their way to the bank
    if (cycle - last_counted <= 8) held_across_swap++;
    if (packets == 0) begin
      busy_until[model_bank] = cycle + ClearCycles;
      empty_mask_closes++;
    end else begin
      busy_until[model_bank] = Forever;
      readout_packets.push_back(packets);
      readout_bank.push_back(model_bank);
      first_word_at.push_back(cycle + FirstWordDelay);
    end
  endfunction

  function automatic void model_count(int channel, hdq_event_t event_data);
    int bin;
    if (model_state != MODEL_OPEN || !open_mask[channel]) return;
    bin = bin_of(channel, event_data);
    reports_counted++;
    last_counted = cycle;
    if (open_flip[channel][bin] == 2) begin
      open_bins[channel][bin] = 1;
      open_uncorrectable[channel] = 1'b1;
      expected_uncorrectable++;
      accumulate_uncorrectable++;
    end else begin
      if (open_flip[channel][bin] == 1) begin
        expected_corrected++;
        accumulate_corrected++;
      end
      if (open_bins[channel][bin] == CountMax) begin
        saturated_bins++;
      end else begin
        open_bins[channel][bin]++;
      end
    end
    open_flip[channel][bin] = 0;
  endfunction

  // One cycle of the model, after the inputs of that cycle are known
  function automatic void model_cycle();
    // Enable
    if (model_state == MODEL_OFF && spec_cfg.enable) begin
      model_state = MODEL_ARMING;
      armed_from  = cycle + ClearCycles;
      for (int bank = 0; bank < 2; bank++) begin
        if (busy_until[bank] <= cycle) busy_until[bank] = cycle + ClearCycles;
      end
      if (readout_packets.size() != 0) reenable_in_readout++;
    end

    // Boundary
    if (tick_at >= 0 && cycle == tick_at + SwapDelay) begin
      tick_at = -1;
      if (model_state == MODEL_OPEN) begin
        if (ms_count + 1 >= open_period) begin
          if (busy_until[1-model_bank] <= cycle) begin
            model_close();
            if (spec_cfg.enable) begin
              model_open(1 - model_bank);
            end else begin
              model_state = MODEL_OFF;
              model_last_bank = model_bank;
            end
          end else begin
            open_extended = 1'b1;
            expected_overruns++;
            ms_count = 0;
          end
        end else begin
          ms_count++;
        end
      end else if (model_state == MODEL_ARMING && cycle >= armed_from) begin
        if (spec_cfg.enable) model_open(1 - model_last_bank);
        else model_state = MODEL_OFF;
      end
    end
    if (tick_at >= 0 && cycle == tick_at + SnapshotDelay) begin
      for (int channel = 0; channel < Channels; channel++) begin
        boundary_live[channel] = live_count[channel];
      end
    end

    // Reports admitted and takes due in this cycle
    for (int lane = 0; lane < Lanes; lane++) begin
      if (report_last[lane].valid) begin
        model_count(int'(report_last[lane].event_data.channel), report_last[lane].event_data);
      end
    end
    report_last = report;
    take_history.push_back(settings_take);
    if (take_history.size() > TakeDelay) begin
      logic [Channels-1:0] due;
      due = take_history.pop_front();
      if (model_state == MODEL_OPEN) begin
        for (int channel = 0; channel < Channels; channel++) begin
          if (due[channel]) open_settings[channel] = 1'b1;
        end
      end
    end

    // Millisecond grid
    if (boundary_time_wanted && time_code.sample_start && cycle > tick_at) begin
      boundary_time = time_code.sample_count;
      boundary_time_wanted = 1'b0;
    end
    if (ms_tick) begin
      tick_at = cycle;
      boundary_sample = sample_index + 1;
      boundary_time_wanted = 1'b1;
    end

    // Packets accepted at the port
    if (spec_sent) begin
      if (readout_packets.size() == 0) begin
        fail("spec_sent with no readout expected");
      end else begin
        readout_packets[0]--;
        if (readout_packets[0] == 0) begin
          busy_until[readout_bank[0]] = cycle + ClearCycles;
          void'(readout_packets.pop_front());
          void'(readout_bank.pop_front());
        end
      end
    end
  endfunction

  // Bank upsets
  int flip_lane;
  int flip_bank;
  int flip_addr;
  logic [CodeWidth-1:0] flip_pattern;
  bit flip_write;
  logic [CodeWidth-1:0] write_code;
  event flip_now;

`ifndef HDQ_GATE_LEVEL
  for (genvar lane = 0; lane < Lanes; lane++) begin : g_flip_lane
    for (genvar bank = 0; bank < 2; bank++) begin : g_flip_bank
      always @(flip_now) begin
        if (flip_lane == lane && flip_bank == bank) begin
          if (flip_write) begin
            u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem[flip_addr] = write_code;
          end else begin
            u_dut.g_lane[lane].u_lane.g_bank[bank].u_ram.mem[flip_addr] ^= flip_pattern;
          end
        end
      end
    end
  end
`endif

  function automatic bit quiet_channel(int channel);
    return cycle - last_report[channel] > 40;
  endfunction

  // A flip goes into a bin of the open bank while no report of that channel is in flight
  // and no boundary is near, so the model knows which read finds it
  task automatic maybe_flip();
    int channel;
    int bin;
    bit near_boundary;
    near_boundary = (tick_at >= 0) || (cycle - last_swap < 64);
    if (!flips_on || model_state != MODEL_OPEN || near_boundary) return;
    if ($urandom_range(0, 999) != 0) return;
    channel = $urandom_range(0, Channels - 1);
    if (!quiet_channel(channel)) return;
    case ($urandom_range(
        0, 3
    ))
      0: bin = Bins - 2;
      1: bin = Bins - 1;
      default: bin = $urandom_range(0, Bins - 1);
    endcase
    if (open_flip[channel][bin] != 0) return;
    flip_lane  = channel / Slots;
    flip_bank  = model_bank;
    flip_addr  = (channel % Slots) * Bins + bin;
    flip_write = 1'b0;
    if ($urandom_range(0, 9) == 0 && bin >= Bins - 2) begin
      // A count just below the top of a busy class bin, to see it saturate
      flip_write = 1'b1;
      write_code = encode(32'hffff_fffe);
      open_bins[channel][bin] = CountMax - 1;
    end else begin
      int first;
      int second;
      first = $urandom_range(0, CodeWidth - 1);
      flip_pattern = CodeWidth'(1) << first;
      open_flip[channel][bin] = 1;
      if ($urandom_range(0, 1) == 0) begin
        do second = $urandom_range(0, CodeWidth - 1); while (second == first);
        flip_pattern |= CodeWidth'(1) << second;
        open_flip[channel][bin] = 2;
      end
    end
    ->flip_now;
  endtask

  // Drives the inputs of one cycle
  task automatic drive_cycle();
    // Time code and millisecond tick
    time_code.locked = cycle >= lock_cycle;
    time_code.phase = SLOT_WIDTH'((cycle - lock_cycle) & 3);
    time_code.sample_start = 1'b0;
    ms_tick = 1'b0;
    if (cycle >= lock_cycle && ((cycle - lock_cycle) & 3) == 0) begin
      sample_index++;
      if (time_load_at >= 0 && sample_index == time_load_at) begin
        sample_count = time_load_value;
        time_load_at = -1;
      end else if (sample_index > 0) begin
        sample_count++;
      end
      time_code.sample_start = 1'b1;
      ms_tick = (sample_index + 1) % MsSamples == 0;
    end
    time_code.sample_count = sample_count;

    // Live time, with counters that wrap now and then
    for (int channel = 0; channel < Channels; channel++) begin
      if ($urandom_range(0, 3) != 0) live_count[channel]++;
    end

    // Reports, at each slot's own phase
    report = '0;
    if (cycle >= lock_cycle && !in_reset) begin
      int slot;
      slot = int'((cycle - lock_cycle - ReportPhase) & 3);
      for (int lane = 0; lane < Lanes; lane++) begin
        int channel;
        channel = lane * Slots + slot;
        if (cycle >= next_report[channel]) begin
          hdq_event_t event_data;
          event_data = '0;
          event_data.channel = CHANNEL_WIDTH'(channel);
          case ($urandom_range(
              0, 9
          ))
            0, 1: event_data.event_class = CLASS_ULTRAWIDE;
            2: event_data.event_class = CLASS_SATURATED;
            default: event_data.event_class = CLASS_NORMAL;
          endcase
          event_data.flags = 6'($urandom);
          if (event_data.event_class == CLASS_NORMAL) begin
            case ($urandom_range(
                0, 3
            ))
              0: event_data.payload = 17'($urandom_range(0, 65535));
              1: event_data.payload = 17'($urandom_range(0, 2000));
              default: event_data.payload = 17'($urandom_range(0, 12000));
            endcase
          end else begin
            event_data.payload = 17'($urandom);
          end
          event_data.ptime = 24'($urandom);
          report[lane].valid = 1'b1;
          report[lane].early = 1'($urandom_range(0, 15) == 0);
          report[lane].event_data = event_data;
          last_report[channel] = cycle;
          next_report[channel] = cycle + 64 + $urandom_range(0, report_gap);
        end
      end
    end

    // Lane setting takes
    settings_take = '0;
    if (take_rate != 0 && !in_reset) begin
      for (int channel = 0; channel < Channels; channel++) begin
        if ($urandom_range(0, take_rate) == 0) settings_take[channel] = 1'b1;
      end
    end

    // Sink: a one-word serializer behind spec_ready, and a port that stalls
    begin
      bit port_ready;
      bit leaving;
      port_ready = $urandom_range(0, 99) < port_percent;
      leaving = out_valid && port_ready && !in_reset;
      spec_sent = leaving && out_last;
      spec_ready = !in_reset && spec_word.valid && (!out_valid || leaving) &&
          $urandom_range(0, 99) < take_percent;
      if (leaving) out_valid = 1'b0;
      if (spec_ready) begin
        out_valid = 1'b1;
        out_last  = spec_word.last;
        take_word();
      end
    end
  endtask

  // Each word taken is checked against the model at once
  task automatic take_word();
    logic [31:0] expected;
    if (expected_words.size() == 0) begin
      fail($sformatf("unexpected spectrum word %08x", spec_word.data));
      return;
    end
    expected = expected_words.pop_front();
    if (spec_word.data !== expected) begin
      fail($sformatf(
           "packet word %0d: got %08x, expected %08x", word_in_packet, spec_word.data, expected));
    end
    if (spec_word.last !== (word_in_packet == PacketWords - 1)) begin
      fail($sformatf("last flag %0b on word %0d", spec_word.last, word_in_packet));
    end
    if (word_in_packet == PacketWords - 1) begin
      if (spec_word.data[2]) seen_extended++;
      if (spec_word.data[1]) seen_uncorrectable_flag++;
      if (spec_word.data[0]) seen_settings_flag++;
      word_in_packet = 0;
      in_packet = 1'b0;
      packets_checked++;
    end else begin
      word_in_packet++;
      in_packet = 1'b1;
    end
  endtask

  // Checks on what the unit shows in each cycle
  task automatic check_outputs();
    if (in_packet && !spec_word.valid) fail("spec_word.valid dropped inside a packet");
    if (first_word_at.size() != 0 && cycle == first_word_at[0]) begin
      if (!spec_word.valid || valid_last) begin
        fail("first word of a readout not presented on time");
      end
      void'(first_word_at.pop_front());
    end
    valid_last = spec_word.valid;
    if (spec_status.integrating !== open_before_last) begin
      fail($sformatf(
           "integrating is %0b, the model has %0b", spec_status.integrating, open_before_last));
    end
    seen_corrected += spec_status.corrected;
    seen_uncorrectable += spec_status.uncorrectable;
    seen_overruns += int'(spec_status.overrun);
  endtask

  // Clock loop: outputs are read and inputs driven in the middle of each cycle
  initial begin
    forever begin
      @(negedge clk);
      cycle++;
      if (reset_request && !in_reset) model_reset();
      in_reset = reset_request;
      rst_n = !reset_request;
      spec_cfg = cfg_request;
      if (!in_reset) check_outputs();
      drive_cycle();
      if (!in_reset) begin
        model_cycle();
        maybe_flip();
      end
      open_before_last = open_before;
      open_before = !in_reset && model_state == MODEL_OPEN;
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_closes(int count, longint limit);
    int target;
    longint deadline;
    target   = closes + count;
    deadline = cycle + limit;
    while (closes < target) begin
      if (cycle > deadline) $fatal(1, "no integration closed within %0d cycles", limit);
      @(negedge clk);
    end
  endtask

  task automatic wait_idle(longint limit);
    longint deadline;
    deadline = cycle + limit;
    while (model_state != MODEL_OFF || readout_packets.size() != 0 || expected_words.size() != 0 ||
           busy_until[0] > cycle || busy_until[1] > cycle) begin
      if (cycle > deadline) $fatal(1, "spectra not idle within %0d cycles", limit);
      @(negedge clk);
    end
    wait_cycles(40);
  endtask

  task automatic check_errors(string where);
    if (seen_corrected != expected_corrected || seen_uncorrectable != expected_uncorrectable) begin
      fail($sformatf(
           "%s: %0d corrected and %0d uncorrectable seen, %0d and %0d expected",
           where,
           seen_corrected,
           seen_uncorrectable,
           expected_corrected,
           expected_uncorrectable
           ));
    end
    if (seen_overruns != expected_overruns) begin
      fail($sformatf("%s: %0d overruns seen, %0d expected", where, seen_overruns, expected_overruns
           ));
    end
  endtask

  task automatic random_bin_map();
    for (int channel = 0; channel < Channels; channel++) begin
      cfg_request.bin_map[channel].offset = 16'($urandom_range(0, 3000));
      cfg_request.bin_map[channel].shift  = 4'($urandom_range(0, 9));
    end
  endtask

  task automatic apply_reset(int length);
    reset_request = 1'b1;
    cfg_request   = SYS_CFG_RESET.spec;
    wait_cycles(length);
    reset_request = 1'b0;
  endtask

  // Covers
  a_cover_overrun :
  cover property (@(posedge clk) disable iff (!rst_n) spec_status.overrun);
  a_cover_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) spec_status.corrected != '0);
  a_cover_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) spec_status.uncorrectable != '0);
  a_cover_stall_in_packet :
  cover property (@(posedge clk) disable iff (!rst_n) spec_word.valid && !spec_ready && in_packet);
`ifndef HDQ_GATE_LEVEL
  a_cover_held_across_swap :
  cover property (@(posedge clk) disable iff (!rst_n)
      u_dut.g_lane[0].u_lane.held != '0 && u_dut.g_lane[0].u_lane.held_bank[0] != u_dut.acc_bank);
`endif

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg_request = SYS_CFG_RESET.spec;
    time_code = '0;
    ms_tick = 1'b0;
    report = '0;
    settings_take = '0;
    spec_ready = 1'b0;
    spec_sent = 1'b0;
    for (int channel = 0; channel < Channels; channel++) begin
      live_count[channel] = (channel % 3 == 0) ? 32'hffff_f000 + 32'($urandom_range(0, 4095)) :
          32'($urandom);
      next_report[channel] = lock_cycle + $urandom_range(0, 300);
      last_report[channel] = 0;
    end
    model_reset();

    apply_reset(5);

    // Full mask, fast sink, bank upsets
    wait_cycles(50);
    random_bin_map();
    cfg_request.period_ms = 10'd4;
    cfg_request.mask = '1;
    cfg_request.enable = 1'b1;
    flips_on = 1'b1;
    take_rate = 30000;
    report_gap = 100;
    wait_closes(3, 80_000);
    time_load_value = 48'h0123_4567_89ab;
    time_load_at = sample_index + 500;
    random_bin_map();
    wait_closes(2, 80_000);

    // Slow sink: deferred swaps
    port_percent = 10;
    cfg_request.period_ms = 10'd2;
    wait_closes(2, 600_000);
    port_percent = 90;
    cfg_request.mask = 16'($urandom) | 16'h0001;
    random_bin_map();
    wait_closes(2, 60_000);

    // One-millisecond integrations of a few channels, and an empty mask
    cfg_request.period_ms = 10'd1;
    cfg_request.mask = 16'h0421;
    wait_closes(2, 60_000);
    cfg_request.mask = '0;
    wait_closes(2, 60_000);
    cfg_request.mask = 16'h8001;
    cfg_request.period_ms = 10'd2;
    wait_closes(2, 60_000);

    // Disable, then enable again while the last spectrum goes out
    cfg_request.mask = '1;
    take_percent = 50;
    wait_closes(1, 60_000);
    cfg_request.enable = 1'b0;
    wait_closes(1, 60_000);
    wait_cycles(300);
    cfg_request.enable = 1'b1;
    take_percent = 90;
    wait_closes(2, 100_000);
    cfg_request.enable = 1'b0;
    flips_on = 1'b0;
    wait_idle(200_000);
    check_errors("after the upsets");

    // Reset in the middle of a readout
    cfg_request.enable = 1'b1;
    cfg_request.period_ms = 10'd2;
    wait_closes(2, 60_000);
    while (!in_packet) @(negedge clk);
    wait_cycles($urandom_range(100, 3000));
    if (readout_packets.size() != 0) reset_in_readout++;
    apply_reset(4);
    seen_corrected = expected_corrected;
    seen_uncorrectable = expected_uncorrectable;
    seen_overruns = expected_overruns;
    wait_cycles(10);
    random_bin_map();
    cfg_request.enable = 1'b1;
    cfg_request.period_ms = 10'd2;
    wait_closes(2, 60_000);
    cfg_request.enable = 1'b0;
    wait_idle(200_000);
    check_errors("at the end");

    // Cover points that the sequence must reach
    if (seen_overruns == 0) fail("no deferred swap");
    if (seen_extended == 0) fail("no packet with EXTENDED");
    if (seen_settings_flag == 0) fail("no packet with SETTINGS");
    if (seen_uncorrectable_flag == 0) fail("no packet with UNCORRECTABLE");
    if (accumulate_corrected == 0 || accumulate_uncorrectable == 0)
      fail("no accumulate error of each kind");
    if (readout_corrected == 0 || readout_uncorrectable == 0) fail("no readout error of each kind");
    if (held_across_swap == 0) fail("no report admitted at a swap");
    if (empty_mask_closes == 0) fail("no integration with an empty mask");
    if (reenable_in_readout == 0) fail("no enable during a readout");
    if (reset_in_readout == 0) fail("no reset during a readout");
    if (saturated_bins == 0) fail("no report added to a bin at its top count");

    $display("closes %0d, packets %0d, reports counted %0d, overruns %0d", closes, packets_checked,
             reports_counted, seen_overruns);
    $display(
        "errors found: accumulate %0d corrected %0d uncorrectable, readout %0d corrected %0d uncorrectable",
        accumulate_corrected, accumulate_uncorrectable, readout_corrected, readout_uncorrectable);
    $display("flags seen: EXTENDED %0d, UNCORRECTABLE %0d, SETTINGS %0d; saturated bins %0d",
             seen_extended, seen_uncorrectable_flag, seen_settings_flag, saturated_bins);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
