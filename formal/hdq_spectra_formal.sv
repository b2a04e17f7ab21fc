// Proof harness of the spectra unit: every admitted report is counted once, in the bank of
// the integration that accumulates in its admission cycle, and read out as such

// The proofs check each property on the state of the same cycle. Simulation runs them as
// concurrent assertions.
`ifdef FORMAL
`define HDQ_CHECK(name, expression) \
  always_comb if (rst_n) name : assert (expression);
`else
`define HDQ_CHECK(name, expression) \
  name : assert property (@(posedge clk) disable iff (!rst_n) expression);
`endif

module hdq_spectra_formal
  import hdq_pkg::*;
#(
    parameter int unsigned SLOTS = 2,
    parameter int unsigned BINS = 8,
    // Shadow count width. A watched bin at its largest count takes no more reports, so
    // the bank counts stay within it.
    parameter int unsigned COUNT_BITS = 2,
    // Least sample periods between two reports of one channel, and between two
    // millisecond ticks (112,500 on the chip)
    parameter int unsigned REPORT_GAP = 16,
    parameter int unsigned TICK_GAP = 9,
    // Largest SPEC_PERIOD drawn
    parameter int unsigned PERIOD_MAX = 2,
    // Zero watches the one bin named by watch_slot and watch_bin, one checks every bin
    parameter bit WATCH_ALL = 1'b0,
    // Zero leaves out the packet words and their invariants, which are the hardest part
    // of the induction
    parameter bit CHECK_PACKETS = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // Time code
    input logic                  tick_in,
    input logic                  time_set_in,
    input logic [TIME_WIDTH-1:0] time_load_in,

    // Reports, one a cycle in the slot's own phase, and lane setting takes
    input logic                                               report_in,
    input event_class_e                                       class_in,
    input logic         [ENERGY_WIDTH-1:0]                    energy_in,
    input logic         [             5:0]                    flags_in,
    input logic         [       SLOTS-1:0]                    take_in,
    input logic         [       SLOTS-1:0][COUNTER_WIDTH-1:0] live_in,

    // Spectrum settings, free in every cycle
    input logic                                     enable_in,
    input logic              [ENG_PERIOD_WIDTH-1:0] period_in,
    input logic              [           SLOTS-1:0] mask_in,
    input hdq_spec_bin_cfg_t [           SLOTS-1:0] map_in,

    // Scheduler: takes a word, and the port accepts a packet's last word
    input logic ready_in,
    input logic sent_in,

    // Bin under watch, held for the trace
    input logic [$clog2(SLOTS)-1:0] watch_slot,
    input logic [ $clog2(BINS)-1:0] watch_bin
);

  localparam int unsigned LANES = 1;
  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned BinWidth = $clog2(BINS);
  localparam int unsigned BankDepth = SLOTS * BINS;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);
  localparam int unsigned PacketWords = 1 + SPEC_HEAD_WORDS + BINS;
  localparam int unsigned WordWidth = $clog2(PacketWords);
  localparam int unsigned NormalBins = BINS - 4;
  localparam int unsigned Watchers = WATCH_ALL ? BankDepth : 1;

  // time_code names the sample leaving the lane input stage, three cycles after the port
  // cycle of its slot 0, so sample period n starts here in port cycle M(n) + 3. The tick
  // of period n - 1 is then in M(n) - 1, and the swap cycle S = M(n) + 33 is 34 cycles
  // later. A report of slot s with report point R is admitted in M(R) + s + 33 and is at
  // the unit's input one cycle before, phase s + 1 of its period. A take pulses in
  // M(n) + s + 18, phase s + 3, and counts like a report admitted 15 cycles later.
  localparam int unsigned TickToSwap = 34;
  localparam int unsigned TakeToAdmit = 15;
  localparam int unsigned ReportPhase = 1;
  localparam int unsigned TakePhase = 3;
  // A clear of 2,048 words frees its bank 2,052 cycles after it starts
  localparam int unsigned ClearCycles = BankDepth + 4;
  localparam int unsigned ClearWidth = $clog2(ClearCycles + 1);
  localparam int unsigned GapWidth = $clog2(4 * REPORT_GAP + 1);
  localparam int unsigned TickWaitWidth = $clog2(4 * TICK_GAP + 1);
  localparam logic [COUNT_BITS-1:0] CountMax = '1;

  typedef logic [COUNT_BITS-1:0] shadow_t;

  typedef enum logic [1:0] {
    MODEL_OFF,
    MODEL_ARMING,
    MODEL_OPEN
  } model_state_e;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Watched bin held
  logic [SlotWidth-1:0] watch_slot_last;
  logic [ BinWidth-1:0] watch_bin_last;

  always_ff @(posedge clk) begin
    watch_slot_last <= watch_slot;
    watch_bin_last  <= watch_bin;
  end

  m_watch_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      watch_slot == watch_slot_last && watch_bin == watch_bin_last);

  logic [Watchers-1:0][BankAddrWidth-1:0] watch_addr;

  always_comb begin
    for (int watcher = 0; watcher < Watchers; watcher++) begin
      watch_addr[watcher] = WATCH_ALL ? BankAddrWidth'(watcher) : {watch_slot, watch_bin};
    end
  end

  // Sample periods and the time code
  logic      [           1:0] phase;
  logic                       sample_start;
  logic      [TIME_WIDTH-1:0] sample_count;
  logic                       load_pending;
  logic      [TIME_WIDTH-1:0] load_value;
  hdq_time_t                  time_code;

  assign sample_start = phase == 2'd0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase        <= '0;
      sample_count <= '0;
      load_pending <= 1'b0;
      load_value   <= '0;
    end else begin
      phase <= phase + 1'b1;
      if (time_set_in) begin
        load_pending <= 1'b1;
        load_value   <= time_load_in;
      end
      if (phase == 2'd3) begin
        if (load_pending && !time_set_in) begin
          sample_count <= load_value;
          load_pending <= 1'b0;
        end else begin
          sample_count <= sample_count + 1'b1;
        end
      end
    end
  end

  always_comb begin
    time_code = '0;
    time_code.locked = 1'b1;
    time_code.phase = phase;
    time_code.sample_start = sample_start;
    time_code.sample_count = sample_count;
  end

  // Millisecond ticks and their boundaries
  logic [TickWaitWidth-1:0] tick_wait;
  logic                     ms_tick;
  logic                     swap_pending;
  logic [              5:0] swap_count;
  logic                     boundary_now;
  logic                     boundary_time_due;
  logic [   TIME_WIDTH-1:0] boundary_time;

  assign ms_tick = tick_in && sample_start && 32'(tick_wait) >= 4 * TICK_GAP;
  assign boundary_now = swap_pending && swap_count == '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_wait         <= TickWaitWidth'(4 * TICK_GAP);
      swap_pending      <= 1'b0;
      swap_count        <= '0;
      boundary_time_due <= 1'b0;
      boundary_time     <= '0;
    end else begin
      if (ms_tick) begin
        tick_wait <= TickWaitWidth'(1);
      end else if (32'(tick_wait) < 4 * TICK_GAP) begin
        tick_wait <= tick_wait + 1'b1;
      end
      if (ms_tick) begin
        swap_pending <= 1'b1;
        swap_count   <= 6'(TickToSwap - 1);
      end else if (swap_pending) begin
        if (swap_count == '0) begin
          swap_pending <= 1'b0;
        end else begin
          swap_count <= swap_count - 1'b1;
        end
      end

      // The boundary's period is the one after the tick's
      if (ms_tick) begin
        boundary_time_due <= 1'b1;
      end else if (boundary_time_due && sample_start) begin
        boundary_time_due <= 1'b0;
        boundary_time     <= sample_count;
      end
    end
  end

  // Settings
  hdq_spec_cfg_t spec_cfg;

  always_comb begin
    spec_cfg = SYS_CFG_RESET.spec;
    spec_cfg.enable = enable_in;
    spec_cfg.period_ms = period_in;
    spec_cfg.mask = '0;
    spec_cfg.mask[SLOTS-1:0] = mask_in;
    for (int slot = 0; slot < SLOTS; slot++) begin
      spec_cfg.bin_map[slot] = map_in[slot];
    end
  end

  m_period_range :
  assume property (@(posedge clk) disable iff (!rst_n)
      period_in != '0 && 32'(period_in) <= PERIOD_MAX);

  // Integration model, in the terms of the specification
  model_state_e                                                         model_state;
  logic                                                                 model_bank;
  logic                                                                 model_last_bank;
  logic              [   ENG_PERIOD_WIDTH-1:0]                          model_period;
  logic              [   ENG_PERIOD_WIDTH-1:0]                          model_ms;
  logic              [         SPEC_BANKS-1:0]                          bank_clean;
  logic              [         SPEC_BANKS-1:0]                          bank_reading;
  logic              [         SPEC_BANKS-1:0][         ClearWidth-1:0] bank_wait;
  logic              [         SPEC_BANKS-1:0]                          bank_free;
  logic              [      COUNTER_WIDTH-1:0]                          model_length;
  logic              [SPEC_SEQUENCE_WIDTH-1:0]                          model_sequence;

  // Context of each bank's integration
  logic              [         SPEC_BANKS-1:0][              SLOTS-1:0] ctx_mask;
  hdq_spec_bin_cfg_t [         SPEC_BANKS-1:0][              SLOTS-1:0] ctx_map;
  logic              [         SPEC_BANKS-1:0][         TIME_WIDTH-1:0] ctx_start;
  logic              [         SPEC_BANKS-1:0][      COUNTER_WIDTH-1:0] ctx_length;
  logic              [         SPEC_BANKS-1:0][SPEC_SEQUENCE_WIDTH-1:0] ctx_sequence;
  logic              [         SPEC_BANKS-1:0]                          ctx_extended;
  logic              [         SPEC_BANKS-1:0][              SLOTS-1:0] ctx_settings;

  logic                                                                 period_due;
  logic                                                                 next_bank;
  logic                                                                 open_now;
  logic                                                                 close_now;
  logic                                                                 defer_now;
  logic                                                                 arm_now;
  logic                                                                 sent_final;
  logic                                                                 read_active;
  logic                                                                 read_bank;

  assign period_due = {1'b0, model_ms} + 1'b1 >= {1'b0, model_period};
  assign next_bank  = model_state == MODEL_OPEN ? !model_bank : !model_last_bank;

  always_comb begin
    for (int bank = 0; bank < SPEC_BANKS; bank++) begin
      bank_free[bank] = bank_clean[bank] && !bank_reading[bank] && bank_wait[bank] == '0;
    end
    close_now = 1'b0;
    open_now  = 1'b0;
    defer_now = 1'b0;
    if (boundary_now) begin
      if (model_state == MODEL_OPEN && period_due) begin
        close_now = bank_free[next_bank];
        open_now  = bank_free[next_bank] && spec_cfg.enable;
        defer_now = !bank_free[next_bank];
      end else if (model_state == MODEL_ARMING) begin
        open_now = bank_free[next_bank] && spec_cfg.enable;
      end
    end
  end

  assign arm_now = model_state == MODEL_OFF && spec_cfg.enable;

  // An armed unit opens, or stops when spectra were disabled meanwhile, at the first
  // boundary that finds its bank free
  logic arming_done;

  assign arming_done = boundary_now && bank_free[next_bank];

  // The integration that accumulates in this cycle, the swap cycle included
  logic                          acc_open;
  logic                          acc_bank;
  logic              [SLOTS-1:0] acc_mask;
  hdq_spec_bin_cfg_t [SLOTS-1:0] acc_map;

  always_comb begin
    if (open_now) begin
      acc_open = 1'b1;
      acc_bank = next_bank;
      acc_mask = spec_cfg.mask[SLOTS-1:0];
      acc_map  = spec_cfg.bin_map[SLOTS-1:0];
    end else begin
      acc_open = model_state == MODEL_OPEN && !close_now;
      acc_bank = model_bank;
      acc_mask = ctx_mask[model_bank];
      acc_map  = ctx_map[model_bank];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_state     <= MODEL_OFF;
      model_bank      <= 1'b0;
      model_last_bank <= 1'b1;
      model_period    <= '0;
      model_ms        <= '0;
      bank_clean      <= '0;
      bank_reading    <= '0;
      bank_wait       <= '0;
      model_length    <= '0;
      model_sequence  <= '0;
      ctx_mask        <= '0;
      ctx_map         <= '0;
      ctx_start       <= '0;
      ctx_length      <= '0;
      ctx_sequence    <= '0;
      ctx_extended    <= '0;
    end else begin
      unique case (model_state)
        MODEL_OFF: if (arm_now) model_state <= MODEL_ARMING;
        MODEL_ARMING: begin
          if (arming_done) begin
            model_state <= spec_cfg.enable ? MODEL_OPEN : MODEL_OFF;
          end
        end
        default: begin
          if (close_now && !open_now) begin
            model_state     <= MODEL_OFF;
            model_last_bank <= model_bank;
          end
        end
      endcase

      if (boundary_now && model_state == MODEL_OPEN) begin
        model_ms <= (period_due || defer_now) ? '0 : model_ms + 1'b1;
      end
      if (defer_now) begin
        ctx_extended[model_bank] <= 1'b1;
      end

      if (open_now) begin
        model_length <= '0;
      end else if (sample_start && model_length != '1) begin
        model_length <= model_length + 1'b1;
      end

      for (int bank = 0; bank < SPEC_BANKS; bank++) begin
        if (bank_wait[bank] != '0) begin
          bank_wait[bank] <= bank_wait[bank] - 1'b1;
        end
        // A bank whose readout clear is running keeps it
        if (arm_now && !bank_reading[bank] && bank_wait[bank] == '0) begin
          bank_clean[bank] <= 1'b1;
          bank_wait[bank]  <= ClearWidth'(ClearCycles - 1);
        end
      end

      if (close_now) begin
        ctx_length[model_bank] <= model_length;
        if (ctx_mask[model_bank] == '0) begin
          bank_clean[model_bank] <= 1'b1;
          bank_wait[model_bank]  <= ClearWidth'(ClearCycles - 1);
        end else begin
          bank_reading[model_bank] <= 1'b1;
        end
      end
      if (sent_final) begin
        bank_clean[read_bank]   <= 1'b1;
        bank_reading[read_bank] <= 1'b0;
        bank_wait[read_bank]    <= ClearWidth'(ClearCycles - 1);
      end

      if (open_now) begin
        model_bank              <= next_bank;
        model_period            <= spec_cfg.period_ms;
        model_ms                <= '0;
        model_sequence          <= model_sequence + 1'b1;
        bank_clean[next_bank]   <= 1'b0;
        ctx_mask[next_bank]     <= spec_cfg.mask[SLOTS-1:0];
        ctx_map[next_bank]      <= spec_cfg.bin_map[SLOTS-1:0];
        ctx_start[next_bank]    <= boundary_time;
        ctx_sequence[next_bank] <= model_sequence;
        ctx_extended[next_bank] <= 1'b0;
      end
    end
  end

  // Lane setting takes, in the integration of their admission cycle
  logic [TakeToAdmit-1:0][SLOTS-1:0] take_line;
  logic [      SLOTS-1:0]            settings_take;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      settings_take[slot] = take_in[slot] && phase == 2'(slot + TakePhase);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_line    <= '0;
      ctx_settings <= '0;
    end else begin
      take_line <= {take_line[TakeToAdmit-2:0], settings_take};
      if (acc_open) begin
        ctx_settings[acc_bank] <= (open_now ? '0 : ctx_settings[acc_bank]) |
            take_line[TakeToAdmit-1];
      end
    end
  end

  // Reports: one a cycle, each in its slot's phase, REPORT_GAP sample periods apart on a
  // channel, and none to a slot whose watched bin is full in the open bank
  logic        [    SLOTS-1:0]                 slot_phase;
  logic        [    SLOTS-1:0][  GapWidth-1:0] report_wait;
  logic        [    SLOTS-1:0]                 slot_full;
  logic                                        report_valid;
  logic        [SlotWidth-1:0]                 report_slot;
  hdq_report_t                                 report;
  shadow_t     [ Watchers-1:0][SPEC_BANKS-1:0] shadow;

  always_comb begin
    slot_full = '0;
    for (int watcher = 0; watcher < Watchers; watcher++) begin
      if (shadow[watcher][model_bank] == CountMax) begin
        slot_full[watch_addr[watcher][BankAddrWidth-1-:SlotWidth]] = 1'b1;
      end
    end
    report_slot = '0;
    for (int slot = 0; slot < SLOTS; slot++) begin
      slot_phase[slot] = phase == 2'(slot + ReportPhase);
      if (slot_phase[slot]) report_slot = SlotWidth'(slot);
    end
    report_valid = report_in && |slot_phase && 32'(report_wait[report_slot]) >= 4 * REPORT_GAP &&
        !slot_full[report_slot];
    report = '0;
    report.valid = report_valid;
    report.event_data.channel = CHANNEL_WIDTH'(report_slot);
    report.event_data.event_class = class_in == CLASS_RESERVED ? CLASS_NORMAL : class_in;
    report.event_data.flags = flags_in;
    report.event_data.payload = PAYLOAD_WIDTH'(energy_in);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_wait <= {SLOTS{GapWidth'(4 * REPORT_GAP)}};
    end else begin
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (report_valid && report_slot == SlotWidth'(slot)) begin
          report_wait[slot] <= GapWidth'(1);
        end else if (32'(report_wait[slot]) < 4 * REPORT_GAP) begin
          report_wait[slot] <= report_wait[slot] + 1'b1;
        end
      end
    end
  end

  // Scheduler: a word is taken only when offered, and after a packet's last word no word
  // is taken until the port accepts it
  hdq_word_t        spec_word;
  logic             spec_ready;
  logic             spec_sent;
  hdq_spec_status_t spec_status;
  logic             in_transit;
  logic             transit_final;

  assign spec_ready = ready_in && spec_word.valid && !(in_transit && !sent_in);
  assign spec_sent  = sent_in && in_transit;

  // Unit under proof
  hdq_spectra #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .BINS (BINS)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .spec_cfg     (spec_cfg),
      .time_code    (time_code),
      .ms_tick      (ms_tick),
      .report       (report),
      .live_count   (live_in),
      .settings_take(settings_take),
      .spec_word    (spec_word),
      .spec_ready   (spec_ready),
      .spec_sent    (spec_sent),
      .spec_status  (spec_status)
  );

  // Bin of a report, as the specification maps it
  function automatic logic [BinWidth-1:0] bin_of(input event_class_e event_class,
                                                 input logic [ENERGY_WIDTH-1:0] energy,
                                                 input hdq_spec_bin_cfg_t map);
    logic [ENERGY_WIDTH-1:0] scaled;
    scaled = (energy - map.offset) >> map.shift;
    if (event_class == CLASS_ULTRAWIDE) return BinWidth'(BINS - 2);
    if (event_class == CLASS_SATURATED) return BinWidth'(BINS - 1);
    if (energy < map.offset) return '0;
    if (32'(scaled) >= NormalBins) return BinWidth'(BINS - 3);
    return BinWidth'(scaled) + 1'b1;
  endfunction

  // Shadow counts: reports counted since each bank's integration opened, by admission cycle
  hdq_report_t                 admitted;
  logic                        admitted_counted;
  logic        [ BinWidth-1:0] admitted_bin;
  logic        [SlotWidth-1:0] admitted_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= '0;
    end else begin
      admitted <= report;
    end
  end

  assign admitted_slot = admitted.event_data.channel[SlotWidth-1:0];
  assign admitted_counted = admitted.valid && acc_open && acc_mask[admitted_slot];
  assign admitted_bin = bin_of(
      admitted.event_data.event_class,
      admitted.event_data.payload[ENERGY_WIDTH-1:0],
      acc_map[admitted_slot]
  );

  // Bank words as the accumulation writes them: a write of a nonzero code is an increment,
  // a write of zero a clear
  logic [   SPEC_BANKS-1:0]                      ram_ce;
  logic [   SPEC_BANKS-1:0]                      ram_we;
  logic [   SPEC_BANKS-1:0][  BankAddrWidth-1:0] ram_addr;
  logic [   SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] ram_wdata;
  logic [   SPEC_BANKS-1:0]                      readout_read;
  logic [BankAddrWidth-1:0]                      readout_addr;

  assign ram_ce[0]    = u_dut.g_lane[0].u_lane.g_bank[0].u_ram.ce;
  assign ram_we[0]    = u_dut.g_lane[0].u_lane.g_bank[0].u_ram.we;
  assign ram_addr[0]  = u_dut.g_lane[0].u_lane.g_bank[0].u_ram.addr;
  assign ram_wdata[0] = u_dut.g_lane[0].u_lane.g_bank[0].u_ram.wdata;
  assign ram_ce[1]    = u_dut.g_lane[0].u_lane.g_bank[1].u_ram.ce;
  assign ram_we[1]    = u_dut.g_lane[0].u_lane.g_bank[1].u_ram.we;
  assign ram_addr[1]  = u_dut.g_lane[0].u_lane.g_bank[1].u_ram.addr;
  assign ram_wdata[1] = u_dut.g_lane[0].u_lane.g_bank[1].u_ram.wdata;
  assign readout_read = u_dut.g_lane[0].u_lane.read_enable;
  assign readout_addr = u_dut.g_lane[0].u_lane.read_addr;

  shadow_t [Watchers-1:0][SPEC_BANKS-1:0] landed;
  logic    [Watchers-1:0][SPEC_BANKS-1:0] increment_write;
  logic    [Watchers-1:0][SPEC_BANKS-1:0] clear_write;
  logic    [Watchers-1:0][SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] landed_code;
  logic    [Watchers-1:0][SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] stored_code;

  for (genvar watcher = 0; watcher < Watchers; watcher++) begin : g_watcher
    for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank
      logic at_watch;

      assign at_watch = ram_ce[bank] && ram_we[bank] && ram_addr[bank] == watch_addr[watcher];
      assign increment_write[watcher][bank] = at_watch && ram_wdata[bank] != '0;
      assign clear_write[watcher][bank] = at_watch && ram_wdata[bank] == '0;

      hdq_secded_enc #(
          .DATA_WIDTH(SPEC_COUNT_WIDTH)
      ) u_enc (
          .data(SPEC_COUNT_WIDTH'(landed[watcher][bank]) + 1'b1),
          .code(landed_code[watcher][bank])
      );

      hdq_secded_enc #(
          .DATA_WIDTH(SPEC_COUNT_WIDTH)
      ) u_enc_stored (
          .data(SPEC_COUNT_WIDTH'(landed[watcher][bank])),
          .code(stored_code[watcher][bank])
      );

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          shadow[watcher][bank] <= '0;
          landed[watcher][bank] <= '0;
        end else begin
          if (open_now && next_bank == 1'(bank)) begin
            shadow[watcher][bank] <= '0;
            landed[watcher][bank] <= '0;
          end
          if (admitted_counted && acc_bank == 1'(bank) &&
              {admitted_slot, admitted_bin} == watch_addr[watcher]) begin
            shadow[watcher][bank] <= (open_now ? '0 : shadow[watcher][bank]) + 1'b1;
          end
          if (increment_write[watcher][bank]) begin
            landed[watcher][bank] <= landed[watcher][bank] + 1'b1;
          end
        end
      end
    end
  end

  // Readout: packets of the closed bank, one per channel of its mask in channel order

  // With one bin watched the other bank words are free, so an upset in one of them may set
  // UNCORRECTABLE in the status word, and that bit is checked only with every bin watched
  function automatic logic [STREAM_WIDTH-1:0] checked_bits(input int unsigned word);
    return !WATCH_ALL && word == PacketWords - 1 ? ~STREAM_WIDTH'(2) : '1;
  endfunction

  logic    [       SLOTS-1:0] read_rest;
  logic    [   SlotWidth-1:0] read_slot;
  logic    [   WordWidth-1:0] read_word;
  logic                       read_last_packet;
  logic    [STREAM_WIDTH-1:0] expected_word;
  logic                       expected_known;
  logic                       word_ok;
  logic    [    BinWidth-1:0] read_bin;
  shadow_t                    expected_count;
  logic                       expected_watched;

  always_comb begin
    read_slot = '0;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (read_rest[slot]) read_slot = SlotWidth'(slot);
    end
    read_last_packet = (read_rest & ~(SLOTS'(1) << read_slot)) == '0;
    read_bin = BinWidth'(read_word - WordWidth'(SPEC_HEAD_WORDS));
    expected_watched = 1'b0;
    expected_count = '0;
    for (int watcher = 0; watcher < Watchers; watcher++) begin
      if (watch_addr[watcher] == {read_slot, read_bin}) begin
        expected_watched = 1'b1;
        expected_count   = shadow[watcher][read_bank];
      end
    end

    expected_known = 1'b1;
    expected_word  = '0;
    if (read_word == '0) begin
      expected_word[28:26] = PACKET_SPEC;
      expected_word[19:16] = 4'(read_slot);
      expected_word[15:0]  = ctx_start[read_bank][TIME_WIDTH-1-:16];
    end else if (read_word == WordWidth'(1)) begin
      expected_word = ctx_start[read_bank][STREAM_WIDTH-1:0];
    end else if (read_word == WordWidth'(2)) begin
      expected_word = ctx_length[read_bank];
    end else if (read_word == WordWidth'(3)) begin
      // Live samples follow the rates unit's counter timing, which this harness leaves out
      expected_known = 1'b0;
    end else if (32'(read_word) == PacketWords - 1) begin
      expected_word[31:16] = ctx_sequence[read_bank];
      expected_word[2]     = ctx_extended[read_bank];
      expected_word[0]     = ctx_settings[read_bank][read_slot];
    end else begin
      expected_known = expected_watched;
      expected_word  = STREAM_WIDTH'(expected_count);
    end
    word_ok = (!expected_known || ((spec_word.data ^ expected_word) & checked_bits(read_word)) ==
               '0) && spec_word.last == (32'(read_word) == PacketWords - 1);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_active   <= 1'b0;
      read_bank     <= 1'b0;
      read_rest     <= '0;
      read_word     <= '0;
      in_transit    <= 1'b0;
      transit_final <= 1'b0;
    end else begin
      if (close_now && ctx_mask[model_bank] != '0) begin
        read_active <= 1'b1;
        read_bank   <= model_bank;
        read_rest   <= ctx_mask[model_bank];
        read_word   <= '0;
      end else if (spec_ready && read_active) begin
        if (32'(read_word) == PacketWords - 1) begin
          read_word   <= '0;
          read_rest   <= read_rest & ~(SLOTS'(1) << read_slot);
          read_active <= !read_last_packet;
        end else begin
          read_word <= read_word + 1'b1;
        end
      end

      if (spec_sent) begin
        in_transit <= 1'b0;
      end
      if (spec_ready && spec_word.last) begin
        in_transit    <= 1'b1;
        transit_final <= read_last_packet;
      end
    end
  end

  assign sent_final = spec_sent && transit_final;

  // Holding registers of the lane
  logic                 binned_valid;
  logic [SlotWidth-1:0] binned_slot;
  logic [    SLOTS-1:0] held;
  logic                 held_read;
  logic [SlotWidth-1:0] turn_slot;

  assign binned_valid = u_dut.g_lane[0].u_lane.binned_valid;
  assign binned_slot  = u_dut.g_lane[0].u_lane.binned_slot;
  assign held         = u_dut.g_lane[0].u_lane.held;
  assign held_read    = u_dut.g_lane[0].u_lane.acc_read.valid;
  assign turn_slot    = u_dut.g_lane[0].u_lane.turn_slot;

  // Unit state, read for the induction. The bank states are the unit's own encoding.
  localparam logic [2:0] UnitDirty = 3'd0;
  localparam logic [2:0] UnitClear = 3'd1;
  localparam logic [2:0] UnitReady = 3'd2;
  localparam logic [2:0] UnitOpen = 3'd3;
  localparam logic [2:0] UnitDrain = 3'd4;
  localparam logic [2:0] UnitRead = 3'd5;
  localparam logic [2:0] UnitRelease = 3'd6;
  localparam int unsigned FifoDepth = 8;

  logic [SPEC_BANKS-1:0][                2:0]                      unit_bank;
  logic [SPEC_BANKS-1:0][     ClearWidth-1:0]                      unit_timer;
  logic [SPEC_BANKS-1:0]                                           bank_holding;
  logic [SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0]                      ram_rdata;
  logic [  Watchers-1:0][     SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] bank_word;

  for (genvar watcher = 0; watcher < Watchers; watcher++) begin : g_bank_word
    assign bank_word[watcher][0] = u_dut.g_lane[0].u_lane.g_bank[0].u_ram.mem[watch_addr[watcher]];
    assign bank_word[watcher][1] = u_dut.g_lane[0].u_lane.g_bank[1].u_ram.mem[watch_addr[watcher]];
  end

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_unit_bank
    assign unit_bank[bank] = 3'(u_dut.bank_state[bank]);
    assign unit_timer[bank] = ClearWidth'(u_dut.bank_timer[bank]);
    assign ram_rdata[bank] = u_dut.g_lane[0].u_lane.g_bank[bank].u_ram.rdata;
    assign bank_holding[bank] = acc_open && acc_bank == 1'(bank) || bank_reading[bank];
  end

  // Reports in the lane: each stage, its slot, and the bank word it is bound for
  hdq_report_t                                    lane_admit;
  hdq_report_t                                    lane_tag;
  logic                                           lane_counted;
  logic                                           lane_counted_bank;
  logic        [SlotWidth-1:0]                    lane_tag_slot;
  logic        [ BinWidth-1:0]                    lane_tag_bin;
  logic                                           lane_binned_bank;
  logic        [ BinWidth-1:0]                    lane_binned_bin;
  logic        [    SLOTS-1:0]                    held_bank;
  logic        [    SLOTS-1:0][     BinWidth-1:0] held_bin;
  logic        [          2:0]                    frame_phase;
  logic        [          4:0][BankAddrWidth+1:0] stage;

  assign lane_admit = u_dut.g_lane[0].u_lane.report_admit;
  assign lane_tag = u_dut.g_lane[0].u_lane.report_q;
  assign lane_counted = u_dut.g_lane[0].u_lane.counted;
  assign lane_counted_bank = u_dut.g_lane[0].u_lane.counted_bank;
  assign lane_binned_bank = u_dut.g_lane[0].u_lane.binned_bank;
  assign lane_binned_bin = u_dut.g_lane[0].u_lane.binned_bin;
  assign held_bank = u_dut.g_lane[0].u_lane.held_bank;
  assign held_bin = u_dut.g_lane[0].u_lane.held_bin;
  assign frame_phase = 3'(u_dut.g_lane[0].u_lane.frame_phase);
  assign lane_tag_slot = lane_tag.event_data.channel[SlotWidth-1:0];
  assign lane_tag_bin = bin_of(
      lane_tag.event_data.event_class,
      lane_tag.event_data.payload[ENERGY_WIDTH-1:0],
      u_dut.acc_map[lane_tag_slot]
  );
  assign stage[0] = {u_dut.g_lane[0].u_lane.read_valid, u_dut.g_lane[0].u_lane.read_target};
  assign stage[1] = {u_dut.g_lane[0].u_lane.code_valid, u_dut.g_lane[0].u_lane.code_target};
  assign stage[2] = u_dut.g_lane[0].u_lane.decode_stage;
  assign stage[3] = u_dut.g_lane[0].u_lane.add_stage;
  assign stage[4] = u_dut.g_lane[0].u_lane.write_stage;

  // Stage entry: {valid, bank, address}
  function automatic logic stage_at(input logic [BankAddrWidth+1:0] entry, input int bank,
                                    input logic [BankAddrWidth-1:0] addr);
    return entry[BankAddrWidth+1] && entry[BankAddrWidth] == 1'(bank) &&
        entry[BankAddrWidth-1:0] == addr;
  endfunction

  // Increments on their way to each watched word
  shadow_t [Watchers-1:0][SPEC_BANKS-1:0] on_way;

  always_comb begin
    for (int watcher = 0; watcher < Watchers; watcher++) begin
      for (int bank = 0; bank < SPEC_BANKS; bank++) begin
        logic [SlotWidth-1:0] slot;
        slot = watch_addr[watcher][BankAddrWidth-1-:SlotWidth];
        on_way[watcher][bank] = shadow_t'(lane_counted && lane_counted_bank == 1'(bank) &&
            {lane_tag_slot, lane_tag_bin} == watch_addr[watcher]);
        on_way[watcher][bank] += shadow_t'(binned_valid && lane_binned_bank == 1'(bank) &&
            {binned_slot, lane_binned_bin} == watch_addr[watcher]);
        on_way[watcher][bank] += shadow_t'(held[slot] && held_bank[slot] == 1'(bank) &&
            {slot, held_bin[slot]} == watch_addr[watcher]);
        for (int index = 0; index < 5; index++) begin
          on_way[watcher][bank] += shadow_t'(stage_at(stage[index], bank, watch_addr[watcher]));
        end
      end
    end
  end

  // Time base and ticks
  `HDQ_CHECK(a_tick_pending, swap_pending == (u_dut.since_tick != '0))
  `HDQ_CHECK(
      a_tick_count,
      !swap_pending || 32'(u_dut.since_tick) + 32'(swap_count) == TickToSwap && 32'(tick_wait) == 32'(u_dut.since_tick))
  `HDQ_CHECK(a_tick_idle, swap_pending || 32'(tick_wait) > TickToSwap)
  `HDQ_CHECK(a_time_due, u_dut.time_wanted == boundary_time_due)

  // Integration state as the model has it
  `HDQ_CHECK(a_state, 2'(u_dut.state) == 2'(model_state))
  `HDQ_CHECK(a_banks, u_dut.acc_bank == model_bank && u_dut.last_bank == model_last_bank)
  `HDQ_CHECK(
      a_period,
      model_state != MODEL_OPEN || u_dut.acc_period == model_period && u_dut.ms_count == model_ms)
  `HDQ_CHECK(a_settings_taken,
             model_state != MODEL_OPEN || u_dut.acc_map[SLOTS-1:0] == ctx_map[model_bank])
  `HDQ_CHECK(
      a_masks,
      u_dut.ctx_mask[0][SLOTS-1:0] == ctx_mask[0] && u_dut.ctx_mask[1][SLOTS-1:0] == ctx_mask[1])
  `HDQ_CHECK(
      a_clear_together,
      !(unit_bank[0] == UnitClear && unit_bank[1] == UnitClear) || unit_timer[0] == unit_timer[1])
  `HDQ_CHECK(
      a_one_reading,
      !(unit_bank[0] inside {UnitDrain, UnitRead, UnitRelease} && unit_bank[1] inside {UnitDrain, UnitRead, UnitRelease}))
  `HDQ_CHECK(
      a_readout_bank,
      u_dut.u_readout.bank_q == u_dut.readout_bank_q && (!u_dut.u_readout.issuing || u_dut.u_readout.active) && u_dut.u_readout.active == (unit_bank[0] == UnitRead || unit_bank[1] == UnitRead) && (!u_dut.u_readout.active || unit_bank[u_dut.readout_bank_q] == UnitRead))

  // Reports in the lane: at most one a slot, each stage a fixed time after admission and the
  // read and write stages in their frame phases
  `HDQ_CHECK(a_lane_admit, lane_admit == admitted)

  // Every report in the lane is bound for an open or draining bank that counts its slot
  function automatic logic bank_takes(input logic bank, input logic [SlotWidth-1:0] slot);
    return unit_bank[bank] inside {UnitOpen, UnitDrain} && u_dut.ctx_mask[bank][slot];
  endfunction

  `HDQ_CHECK(a_tag_bank, !lane_counted || bank_takes(lane_counted_bank, lane_tag_slot))
  `HDQ_CHECK(a_bin_bank, !binned_valid || bank_takes(lane_binned_bank, binned_slot))

  for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot_check
    localparam logic [2:0] Turn = 3'(2 * slot);

    `HDQ_CHECK(a_held_bank, !held[slot] || bank_takes(held_bank[slot], SlotWidth'(slot)))

    `HDQ_CHECK(
        a_wait_tag,
        !(lane_tag.valid && lane_tag_slot == SlotWidth'(slot)) || report_wait[slot] == GapWidth'(2))
    `HDQ_CHECK(
        a_wait_bin,
        !(binned_valid && binned_slot == SlotWidth'(slot)) || report_wait[slot] == GapWidth'(3))
    `HDQ_CHECK(a_wait_held,
               !held[slot]
               || 32'(report_wait[slot]) >= 4 && 32'(report_wait[slot]) + 32'(3'(Turn - frame_phase)) <= 11)
    for (genvar index = 0; index < 5; index++) begin : g_stage
      `HDQ_CHECK(a_stage_bank,
                 !(stage[index][BankAddrWidth+1]
                 && stage[index][BankAddrWidth-1-:SlotWidth] == SlotWidth'(slot))
                 || bank_takes(
                 stage[index][BankAddrWidth], SlotWidth'(slot)))
      `HDQ_CHECK(a_wait_stage,
                 !(stage[index][BankAddrWidth+1]
                 && stage[index][BankAddrWidth-1-:SlotWidth] == SlotWidth'(slot))
                 || frame_phase == 3'(Turn + index + 1)
                 && 32'(report_wait[slot]) >= 5 + index && 32'(report_wait[slot]) <= 12 + index)
    end
  end

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_unit_bank_check
    `HDQ_CHECK(
        a_bank_open,
        (unit_bank[bank] == UnitOpen) == (model_state == MODEL_OPEN && model_bank == 1'(bank)))
    `HDQ_CHECK(a_bank_timer,
               unit_bank[bank] inside {UnitClear, UnitRelease}
               ? unit_timer[bank] != '0 && 32'(unit_timer[bank]) < ClearCycles
               : unit_bank[bank] == UnitDrain || unit_timer[bank] == '0)
    `HDQ_CHECK(a_bank_known, unit_bank[bank] <= UnitRelease)
    // An enable clears the next bank, and the last one too when no readout holds it
    `HDQ_CHECK(a_bank_armed,
               unit_bank[bank] != UnitClear || model_state == MODEL_ARMING
               && (1'(bank) != model_last_bank || unit_bank[!bank] == UnitClear))
    // A bank that is read out or cleared after its readout held the last integration
    `HDQ_CHECK(a_bank_last,
               !(unit_bank[bank] inside {UnitDrain, UnitRead, UnitRelease})
               || 1'(bank) == (model_state == MODEL_OPEN ? !model_bank : model_last_bank))
  end

  // Bank and readout state against the model
  function automatic int unsigned ones(input logic [SLOTS-1:0] bits);
    int unsigned count;
    count = 0;
    for (int slot = 0; slot < SLOTS; slot++) count += 32'(bits[slot]);
    return count;
  endfunction

  int unsigned taken_words;
  int unsigned taken_packets;
  int unsigned issued_words;
  int unsigned issued_packets;
  int unsigned readout_mask_packets;
  int unsigned readout_stages;
  logic [SLOTS-1:0] unit_rest;

  always_comb begin
    unit_rest = u_dut.u_readout.rest[SLOTS-1:0];
    readout_mask_packets = ones(ctx_mask[read_bank]);
    taken_packets = read_active ? ones(ctx_mask[read_bank] & ~read_rest) : readout_mask_packets;
    taken_words = taken_packets * PacketWords + (read_active ? 32'(read_word) : 0);
    issued_packets = u_dut.u_readout.issuing ?
        ones(ctx_mask[read_bank] & ~(unit_rest | SLOTS'(1) << u_dut.u_readout.channel)) :
        readout_mask_packets;
    issued_words = issued_packets * PacketWords
        + (u_dut.u_readout.issuing ? 32'(u_dut.u_readout.word) : 0);
    readout_stages = 32'(u_dut.u_readout.read_valid) + 32'(u_dut.u_readout.code_valid)
        + 32'(u_dut.u_readout.decode_valid);
  end

  // Packet and word of the place some words after the next word to be taken
  typedef struct packed {
    logic [SlotWidth:0]   packet;
    logic [WordWidth-1:0] word;
  } place_t;

  function automatic place_t place_after(input place_t place, input logic [3:0] words);
    logic [WordWidth:0] word;
    word = {1'b0, place.word} + (WordWidth + 1)'(words);
    if (32'(word) >= PacketWords) begin
      return '{packet: place.packet + 1'b1, word: WordWidth'(32'(word) - PacketWords)};
    end
    return '{packet: place.packet, word: WordWidth'(word)};
  endfunction

  place_t taken_place;

  assign taken_place = '{
          packet: (SlotWidth + 1)'(taken_packets),
          word: read_active ? read_word : '0
      };

  // Packet ends in the readout FIFO and pipeline, by their place after the words taken
  logic [FifoDepth-1:0] fifo_end_ok;
  logic [          2:0] stage_end_ok;

  always_comb begin
    place_t place;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      fifo_end_ok[entry] = 32'(entry) >= 32'(u_dut.u_readout.fifo_count)
          || u_dut.u_readout.fifo_last[3'(u_dut.u_readout.read_pointer + 3'(entry))]
            == (32'(place_after(taken_place, 4'(entry)).word) == PacketWords - 1);
    end
    place = place_after(taken_place, 4'(u_dut.u_readout.fifo_count));
    stage_end_ok[0] = !u_dut.u_readout.decode_stage.valid
        || u_dut.u_readout.decode_stage.last == (32'(place.word) == PacketWords - 1);
    place = place_after(place, 4'(u_dut.u_readout.decode_stage.valid));
    stage_end_ok[1] = !u_dut.u_readout.code_valid
        || u_dut.u_readout.code_item.last == (32'(place.word) == PacketWords - 1);
    place = place_after(place, 4'(u_dut.u_readout.code_valid));
    stage_end_ok[2] = !u_dut.u_readout.read_valid
        || u_dut.u_readout.read_item.last == (32'(place.word) == PacketWords - 1);
  end

  `HDQ_CHECK(
      a_read_ends,
      !(bank_reading[read_bank] && unit_bank[read_bank] == UnitRead) || fifo_end_ok == '1 && stage_end_ok == '1)

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_model_bank
    `HDQ_CHECK(a_bank_reading, (unit_bank[bank] inside {UnitDrain, UnitRead}) == bank_reading[bank])
    `HDQ_CHECK(a_bank_wait,
               (unit_bank[bank] inside {UnitClear, UnitRelease}) == (bank_wait[bank] != '0)
               && (bank_wait[bank] == '0 || unit_timer[bank] == bank_wait[bank]))
    `HDQ_CHECK(a_bank_ready, (unit_bank[bank] == UnitReady) == bank_free[bank])
    `HDQ_CHECK(a_bank_clean,
               (unit_bank[bank] inside {UnitClear, UnitRelease, UnitReady}) == bank_clean[bank])
  end

  // Words issued and not yet taken are in the readout pipeline or its FIFO, and packets
  // whose last word has been issued are counted until the port accepts them
  `HDQ_CHECK(
      a_read_model,
      (read_active || in_transit) == bank_reading[read_bank] && (!bank_reading[read_bank] || unit_bank[read_bank] == UnitDrain || u_dut.readout_bank_q == read_bank) && (!bank_reading[!read_bank]))
  `HDQ_CHECK(
      a_read_drain,
      !(bank_reading[read_bank] && unit_bank[read_bank] == UnitDrain) || read_active && read_word == '0 && read_rest == ctx_mask[read_bank] && !in_transit)
  `HDQ_CHECK(
      a_read_position,
      !(bank_reading[read_bank] && unit_bank[read_bank] == UnitRead) || issued_words == taken_words + 32'(u_dut.u_readout.reserved) && 32'(u_dut.u_readout.reserved) == 32'(u_dut.u_readout.fifo_count) + readout_stages && (!u_dut.u_readout.issuing || ctx_mask[read_bank][u_dut.u_readout.channel] && (unit_rest & ~ctx_mask[read_bank]) == '0 && !unit_rest[u_dut.u_readout.channel]) && 32'(u_dut.u_readout.outstanding) == issued_words / PacketWords - taken_packets + 32'(in_transit) && (!in_transit || transit_final == !read_active && taken_packets != 0 && (!read_active || read_word == '0)) && (!u_dut.u_readout.issuing || read_active && 32'(u_dut.u_readout.word) < PacketWords && ((unit_rest | SLOTS'(1) << u_dut.u_readout.channel) & ~read_rest) == '0 && unit_rest == (ctx_mask[read_bank] & ~((SLOTS'(2) << u_dut.u_readout.channel) - 1'b1))))
  `HDQ_CHECK(
      a_read_rest,
      !read_active || read_rest != '0 && read_rest == (ctx_mask[read_bank] & ~((SLOTS'(1) << read_slot) - 1'b1)) && 32'(read_word) < PacketWords)
  `HDQ_CHECK(
      a_read_idle,
      bank_reading != '0 || !u_dut.u_readout.active && u_dut.u_readout.reserved == '0 && u_dut.u_readout.outstanding == '0 && !in_transit && !read_active)

  `HDQ_CHECK(
      a_fifo_pointers,
      3'(u_dut.u_readout.write_pointer - u_dut.u_readout.read_pointer) == 3'(u_dut.u_readout.fifo_count) && 32'(u_dut.u_readout.fifo_count) <= FifoDepth)
  `HDQ_CHECK(
      a_readout_idle,
      u_dut.u_readout.active || u_dut.u_readout.reserved == '0 && u_dut.u_readout.fifo_count == '0 && readout_stages == 0 && u_dut.u_readout.outstanding == '0)

  // Packet words waiting in the readout FIFO and pipeline, needed when the packets are checked
  function automatic logic [STREAM_WIDTH:0] expected_at(input place_t place);
    logic [SlotWidth:0] packet;
    int unsigned word;
    logic [SlotWidth:0] seen;
    logic [SlotWidth-1:0] slot;
    logic [BinWidth-1:0] bin;
    logic [STREAM_WIDTH:0] result;
    packet = place.packet;
    word   = 32'(place.word);
    seen   = 0;
    slot   = '0;
    for (int index = 0; index < SLOTS; index++) begin
      if (ctx_mask[read_bank][index]) begin
        if (seen == packet) slot = SlotWidth'(index);
        seen++;
      end
    end
    bin = BinWidth'(word - SPEC_HEAD_WORDS);
    result = {1'b1, STREAM_WIDTH'(0)};
    if (word == 0) begin
      result[28:26] = PACKET_SPEC;
      result[19:16] = 4'(slot);
      result[15:0]  = ctx_start[read_bank][TIME_WIDTH-1-:16];
    end else if (word == 1) begin
      result[STREAM_WIDTH-1:0] = ctx_start[read_bank][STREAM_WIDTH-1:0];
    end else if (word == 2) begin
      result[STREAM_WIDTH-1:0] = ctx_length[read_bank];
    end else if (word == 3) begin
      result[STREAM_WIDTH] = 1'b0;
    end else if (word == PacketWords - 1) begin
      result[31:16] = ctx_sequence[read_bank];
      result[2]     = ctx_extended[read_bank];
      result[0]     = ctx_settings[read_bank][slot];
    end else begin
      result[STREAM_WIDTH] = 1'b0;
      for (int watcher = 0; watcher < Watchers; watcher++) begin
        if (watch_addr[watcher] == {slot, bin}) begin
          result = {1'b1, STREAM_WIDTH'(shadow[watcher][read_bank])};
        end
      end
    end
    return result;
  endfunction

  // Place, slot and bank word of each readout stage, oldest first
  logic [FifoDepth-1:0]                 fifo_word_ok;
  logic [          2:0]                 stage_kind_ok;
  logic [          2:0]                 stage_bin_ok;
  logic [          2:0][STREAM_WIDTH:0] stage_expected;

  always_comb begin
    place_t place;
    logic [2:0][5:0] kinds;
    logic [2:0] valid;
    logic [2:0][SlotWidth-1:0] channel;
    for (int entry = 0; entry < FifoDepth; entry++) begin
      logic [STREAM_WIDTH:0] expected;
      expected = expected_at(place_after(taken_place, 4'(entry)));
      fifo_word_ok[entry] = 32'(entry) >= 32'(u_dut.u_readout.fifo_count) || !expected[STREAM_WIDTH]
          || ((u_dut.u_readout.fifo_data[3'(u_dut.u_readout.read_pointer + 3'(entry))]
            ^ expected[STREAM_WIDTH-1:0]) & checked_bits(
          32'(place_after(taken_place, 4'(entry)).word))) == '0;
    end
    valid = {
      u_dut.u_readout.read_valid,
      u_dut.u_readout.code_valid,
      u_dut.u_readout.decode_valid
    };
    kinds = {
      6'(u_dut.u_readout.read_item.kind),
      6'(u_dut.u_readout.code_item.kind),
      6'(u_dut.u_readout.decode_stage.kind)
    };
    channel = {
      SlotWidth'(u_dut.u_readout.read_item.channel),
      SlotWidth'(u_dut.u_readout.code_item.channel),
      SlotWidth'(u_dut.u_readout.decode_stage.channel)
    };
    place = place_after(taken_place, 4'(u_dut.u_readout.fifo_count));
    for (int index = 0; index < 3; index++) begin
      int unsigned word;
      logic [SlotWidth:0] packet;
      logic [SlotWidth:0] seen;
      logic [SlotWidth-1:0] slot;
      word   = 32'(place.word);
      packet = place.packet;
      seen   = 0;
      slot   = '0;
      for (int other = 0; other < SLOTS; other++) begin
        if (ctx_mask[read_bank][other]) begin
          if (seen == packet) slot = SlotWidth'(other);
          seen++;
        end
      end
      stage_expected[index] = expected_at(place);
      stage_kind_ok[index] = !valid[index] || channel[index] == slot
          && 32'(kinds[index]) == (word < SPEC_HEAD_WORDS ? word : word == PacketWords - 1 ? 5 : 4);
      stage_bin_ok[index] = 1'b1;
      for (int watcher = 0; watcher < Watchers; watcher++) begin
        if (valid[index] && word >= SPEC_HEAD_WORDS && word < PacketWords - 1
            && watch_addr[watcher] == {slot, BinWidth'(word - SPEC_HEAD_WORDS)}) begin
          if (index == 0) begin
            stage_bin_ok[index] = u_dut.u_readout.decode_count
                == SPEC_COUNT_WIDTH'(shadow[watcher][read_bank]) && !u_dut.u_readout.decode_double;
          end else if (index == 1) begin
            stage_bin_ok[index] = u_dut.u_readout.u_decode.code_raw == bank_word[watcher][read_bank];
          end else begin
            stage_bin_ok[index] = ram_rdata[read_bank] == bank_word[watcher][read_bank];
          end
        end
      end
      place = place_after(place, 4'(valid[index]));
    end
  end

  logic [SLOTS-1:0] settings_due;

  assign settings_due = u_dut.take_due[SLOTS-1:0];

  if (CHECK_PACKETS) begin : g_packet_check
    `HDQ_CHECK(a_read_words,
               !(bank_reading[read_bank] && unit_bank[read_bank] == UnitRead)
               || fifo_word_ok == '1 && stage_kind_ok == '1 && stage_bin_ok == '1)
    // No bank word is ever upset here
    `HDQ_CHECK(a_no_double, !WATCH_ALL || !u_dut.u_readout.packet_double)
    `HDQ_CHECK(a_contexts,
               u_dut.ctx_start == ctx_start && u_dut.ctx_length == ctx_length
               && u_dut.ctx_sequence == ctx_sequence && u_dut.ctx_extended == ctx_extended
               && u_dut.boundary_time == boundary_time && u_dut.length_count == model_length
               && u_dut.sequence_next == model_sequence
               && u_dut.take_delay[TakeToAdmit-1:0] == take_line)
    for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_settings
      `HDQ_CHECK(a_settings_context,
                 ctx_settings[bank] == (u_dut.ctx_settings[bank][SLOTS-1:0]
                 | (model_state == MODEL_OPEN && model_bank == 1'(bank) ? settings_due : '0)))
    end
  end

  // Bank words against the shadow counts: a word holds its landed increments, and the rest
  // are on their way to it through the lane
  for (genvar watcher = 0; watcher < Watchers; watcher++) begin : g_word_check
    for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank
      logic [SPEC_CODE_WIDTH-1:0] word;

      assign word = bank_word[watcher][bank];

      `HDQ_CHECK(a_on_way,
                 32'(landed[watcher][bank]) + 32'(on_way[watcher][bank])
                 == 32'(shadow[watcher][bank])
                 && (on_way[watcher][bank] == '0 || unit_bank[bank] inside {UnitOpen, UnitDrain}
                   && ctx_mask[bank][watch_addr[watcher][BankAddrWidth-1-:SlotWidth]]))
      `HDQ_CHECK(a_word_held,
                 !(unit_bank[bank] inside {UnitOpen, UnitDrain, UnitRead})
                 || word == stored_code[watcher][bank])
      `HDQ_CHECK(a_word_clear,
                 !(unit_bank[bank] == UnitReady
                 || unit_bank[bank] inside {UnitClear, UnitRelease}
                 && 32'(unit_timer[bank]) + 32'(watch_addr[watcher]) < BankDepth + 1)
                 || word == '0)
      `HDQ_CHECK(a_read_word, !stage_at(stage[0], bank, watch_addr[watcher]
                 ) || ram_rdata[bank] == word)
      `HDQ_CHECK(a_code_word, !stage_at(stage[1], bank, watch_addr[watcher]
                 ) || u_dut.g_lane[0].u_lane.u_decode.code_raw == word)
      `HDQ_CHECK(a_decode_word, !stage_at(stage[2], bank, watch_addr[watcher]
                 ) || u_dut.g_lane[0].u_lane.decode_count == SPEC_COUNT_WIDTH
                     '(landed[watcher][bank]) && !u_dut.g_lane[0].u_lane.decode_double)
      `HDQ_CHECK(
          a_add_word, !stage_at(stage[3], bank, watch_addr[watcher]
          ) || u_dut.g_lane[0].u_lane.add_count == SPEC_COUNT_WIDTH'(landed[watcher][bank]) + 1'b1)
      `HDQ_CHECK(a_write_word, !stage_at(stage[4], bank, watch_addr[watcher]
                 ) || u_dut.g_lane[0].u_lane.write_code == landed_code[watcher][bank])
    end
  end

  // Properties

  // Packets: words only while a readout is due, each word as the integration left it, and
  // once a packet has started its words come without a gap
  `HDQ_CHECK(a_word_due, !CHECK_PACKETS || !spec_ready || read_active)
  `HDQ_CHECK(a_word_value, !CHECK_PACKETS || !(spec_ready && read_active) || word_ok)
  `HDQ_CHECK(a_packet_unbroken,
             !CHECK_PACKETS || !read_active || read_word == '0 || spec_word.valid)
  // The unit integrates exactly when the model does, one cycle later in its status
  logic model_open_last;
  logic model_defer_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      model_open_last  <= 1'b0;
      model_defer_last <= 1'b0;
    end else begin
      model_open_last  <= model_state == MODEL_OPEN;
      model_defer_last <= defer_now;
    end
  end

  `HDQ_CHECK(a_integrating, spec_status.integrating == model_open_last)
  `HDQ_CHECK(a_overrun, spec_status.overrun == model_defer_last)

  for (genvar watcher = 0; watcher < Watchers; watcher++) begin : g_watch_check
    for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank_check
      // An increment lands only for a report counted in this bank's integration and not yet
      // landed, and writes the count of increments so far
      `HDQ_CHECK(a_increment_owned,
                 !increment_write[watcher][bank] || landed[watcher][bank] != shadow[watcher][bank])
      `HDQ_CHECK(a_increment_value,
                 !increment_write[watcher][bank] || ram_wdata[bank] == landed_code[watcher][bank])
      // The readout reads a bin only after every increment tagged for it has landed
      `HDQ_CHECK(a_read_landed,
                 !(readout_read[bank] && readout_addr == watch_addr[watcher])
                 || landed[watcher][bank] == shadow[watcher][bank])
      // A bank that holds an integration or its readout is never cleared
      `HDQ_CHECK(a_clear_free, !clear_write[watcher][bank] || !bank_holding[bank])
    end
  end

  // A binned report never lands on a held one that has not been read
  `HDQ_CHECK(a_holding,
             !binned_valid || !held[binned_slot] || held_read && turn_slot == binned_slot)

  // Reach: a report admitted in a swap cycle, an increment on the watched word, and one
  // that lands after its integration has closed
  c_swap_report :
  cover property (@(posedge clk) disable iff (!rst_n) admitted_counted && open_now);
  c_landed :
  cover property (@(posedge clk) disable iff (!rst_n) |increment_write);
  c_landed_closed :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(increment_write & {Watchers{unit_bank[1] == UnitDrain, unit_bank[0] == UnitDrain}}));

endmodule
