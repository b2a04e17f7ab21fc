// Energy spectra: a 512-bin histogram of every channel's admitted reports, double-buffered.
// Each lane has two banks. One accumulates while the other is read out and cleared, and all
// lanes swap together in the swap cycle of a millisecond boundary, 34 cycles after ms_tick.
// Here we keep the integration and bank state machines, each bank's context, the live-time
// snapshots and the error counts. The lanes accumulate and the readout builds the packets.
module hdq_spectra
  import hdq_pkg::*;
#(
    parameter int unsigned LANES = NUM_LANES,
    parameter int unsigned SLOTS = NUM_SLOTS,
    parameter int unsigned BINS  = SPEC_BINS
) (
    input  logic                                                  clk,
    input  logic                                                  rst_n,
    // The budget and burst are the scheduler's, and the time code's phase is not needed
    /* verilator lint_off UNUSEDSIGNAL */
    input  hdq_spec_cfg_t                                         spec_cfg,
    input  hdq_time_t                                             time_code,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                                  ms_tick,
    input  hdq_report_t      [      LANES-1:0]                    report,
    input  logic             [LANES*SLOTS-1:0][COUNTER_WIDTH-1:0] live_count,
    input  logic             [LANES*SLOTS-1:0]                    settings_take,
    output hdq_word_t                                             spec_word,
    input  logic                                                  spec_ready,
    input  logic                                                  spec_sent,
    output hdq_spec_status_t                                      spec_status
);

  localparam int unsigned Channels = LANES * SLOTS;
  localparam int unsigned ChannelWidth = $clog2(Channels);
  localparam int unsigned SlotWidth = $clog2(SLOTS);
  localparam int unsigned BankDepth = SLOTS * BINS;
  localparam int unsigned BankAddrWidth = $clog2(BankDepth);

  // Cycles from ms_tick, in the last sample period n-1 before a boundary at n, to the
  // live-time snapshot and to the swap cycle S = M(n) + 33. A LIVE counter shows a status
  // two cycles after it, and slot s's status of sample n comes at M(n) + s + 18, so the
  // counters of cycle M(n) + 19 hold exactly the samples before n on every slot.
  localparam int unsigned SnapshotDelay = 20;
  localparam int unsigned SwapDelay = 34;
  localparam int unsigned TickWidth = $clog2(SwapDelay + 1);

  // A clear starting at the edge of cycle t writes every word and frees the bank in
  // cycle t + BankDepth + 4
  localparam int unsigned ClearLoad = BankDepth + 3;
  // The last report admitted before a swap is written 14 cycles after it
  localparam int unsigned DrainLoad = 15;
  localparam int unsigned TimerWidth = $clog2(ClearLoad + 1);
  localparam int unsigned PeriodWidth = $bits(spec_cfg.period_ms);
  localparam int unsigned TakeDelay = 16;

  typedef enum logic [1:0] {
    SPECTRA_OFF,
    SPECTRA_ARMING,
    SPECTRA_OPEN
  } spectra_state_e;

  // CLEAR is the clear of an enable, RELEASE the clear after a readout
  typedef enum logic [2:0] {
    BANK_DIRTY,
    BANK_CLEAR,
    BANK_READY,
    BANK_OPEN,
    BANK_DRAIN,
    BANK_READ,
    BANK_RELEASE
  } bank_state_e;

  // Millisecond boundary timing
  logic [ TickWidth-1:0] since_tick;
  logic                  snapshot_now;
  logic                  boundary_now;
  logic                  time_wanted;
  logic [TIME_WIDTH-1:0] boundary_time;

  assign snapshot_now = since_tick == TickWidth'(SnapshotDelay);
  assign boundary_now = since_tick == TickWidth'(SwapDelay);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_tick    <= '0;
      time_wanted   <= 1'b0;
      boundary_time <= '0;
    end else begin
      if (ms_tick) begin
        since_tick <= TickWidth'(1);
      end else if (boundary_now) begin
        since_tick <= '0;
      end else if (since_tick != '0) begin
        since_tick <= since_tick + 1'b1;
      end

      // The start time is the count of the boundary's own period, the first to start
      // after the tick
      if (ms_tick) begin
        time_wanted <= 1'b1;
      end else if (time_wanted && time_code.sample_start) begin
        time_wanted   <= 1'b0;
        boundary_time <= time_code.sample_count;
      end
    end
  end

  // Live-time snapshots
  logic [Channels-1:0][COUNTER_WIDTH-1:0] live_boundary;
  logic [Channels-1:0][COUNTER_WIDTH-1:0] live_open;
  logic [Channels-1:0][COUNTER_WIDTH-1:0] live_result;

  // Integration and bank state
  spectra_state_e state;
  bank_state_e [SPEC_BANKS-1:0] bank_state;
  logic [SPEC_BANKS-1:0][TimerWidth-1:0] bank_timer;
  logic acc_bank;
  logic last_bank;
  logic [PeriodWidth-1:0] acc_period;
  logic [PeriodWidth-1:0] ms_count;
  hdq_spec_bin_cfg_t [Channels-1:0] acc_map;
  logic [COUNTER_WIDTH-1:0] length_count;
  logic [SPEC_SEQUENCE_WIDTH-1:0] sequence_next;

  // Context of each bank's integration
  logic [SPEC_BANKS-1:0][Channels-1:0] ctx_mask;
  logic [SPEC_BANKS-1:0][TIME_WIDTH-1:0] ctx_start;
  logic [SPEC_BANKS-1:0][SPEC_SEQUENCE_WIDTH-1:0] ctx_sequence;
  logic [SPEC_BANKS-1:0][COUNTER_WIDTH-1:0] ctx_length;
  logic [SPEC_BANKS-1:0] ctx_extended;
  logic [SPEC_BANKS-1:0][Channels-1:0] ctx_settings;
  logic [SPEC_BANKS-1:0][Channels-1:0] ctx_uncorrectable;

  // Lane and readout wiring
  logic [LANES-1:0][SPEC_BANKS-1:0] lane_pending;
  logic [SPEC_BANKS-1:0] pending;
  logic [LANES-1:0] counted;
  logic [LANES-1:0] counted_bank;
  logic [LANES-1:0] increment_valid;
  logic [LANES-1:0] increment_bank;
  logic [LANES-1:0][SlotWidth-1:0] increment_slot;
  logic [LANES-1:0] increment_single;
  logic [LANES-1:0] increment_double;
  logic [LANES-1:0][SPEC_BANKS-1:0] read_enable;
  logic [BankAddrWidth-1:0] read_addr;
  logic [LANES-1:0][SPEC_BANKS-1:0][SPEC_CODE_WIDTH-1:0] bank_rdata;
  logic [SPEC_BANKS-1:0] clear_enable;
  logic [SPEC_BANKS-1:0][BankAddrWidth-1:0] clear_addr;
  logic readout_start;
  logic readout_bank;
  logic readout_busy;
  logic readout_done;
  logic readout_single;
  logic readout_double;
  logic [ChannelWidth-1:0] readout_channel;

  always_comb begin
    pending = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      pending |= lane_pending[lane];
    end
  end

  // Boundary decision, in the swap cycle
  logic period_due;
  logic next_bank;
  logic next_ready;
  logic open_now;
  logic close_now;
  logic defer_now;
  logic arm_now;
  logic open_bank;

  assign period_due = {1'b0, ms_count} + 1'b1 >= {1'b0, acc_period};
  assign next_bank  = (state == SPECTRA_OPEN) ? !acc_bank : !last_bank;
  assign next_ready = bank_state[next_bank] == BANK_READY;

  always_comb begin
    close_now = 1'b0;
    open_now  = 1'b0;
    defer_now = 1'b0;
    unique case (state)
      SPECTRA_OPEN: begin
        if (boundary_now && period_due) begin
          close_now = next_ready;
          open_now  = next_ready && spec_cfg.enable;
          defer_now = !next_ready;
        end
      end
      SPECTRA_ARMING: open_now = boundary_now && next_ready && spec_cfg.enable;
      default: ;
    endcase
  end

  assign arm_now   = state == SPECTRA_OFF && spec_cfg.enable;
  assign open_bank = next_bank;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= SPECTRA_OFF;
      acc_bank      <= 1'b0;
      last_bank     <= 1'b1;
      acc_period    <= '0;
      ms_count      <= '0;
      acc_map       <= '0;
      sequence_next <= '0;
    end else begin
      unique case (state)
        SPECTRA_OFF: begin
          if (arm_now) begin
            state <= SPECTRA_ARMING;
          end
        end
        SPECTRA_ARMING: begin
          if (boundary_now && next_ready) begin
            state <= spec_cfg.enable ? SPECTRA_OPEN : SPECTRA_OFF;
          end
        end
        default: begin
          if (close_now && !open_now) begin
            state     <= SPECTRA_OFF;
            last_bank <= acc_bank;
          end
        end
      endcase

      if (boundary_now && state == SPECTRA_OPEN) begin
        ms_count <= (period_due || defer_now) ? '0 : ms_count + 1'b1;
      end

      if (open_now) begin
        acc_bank      <= open_bank;
        acc_period    <= spec_cfg.period_ms;
        acc_map       <= spec_cfg.bin_map[Channels-1:0];
        ms_count      <= '0;
        sequence_next <= sequence_next + 1'b1;
      end
    end
  end

  // Bank state machines
  logic [SPEC_BANKS-1:0] drain_done;

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank_state
    logic busy_elsewhere;

    assign busy_elsewhere = bank_state[bank] inside {BANK_DRAIN, BANK_READ, BANK_RELEASE};
    assign drain_done[bank] = bank_state[bank] == BANK_DRAIN && bank_timer[bank] == '0 &&
        !pending[bank];
    assign clear_enable[bank] = bank_state[bank] inside {BANK_CLEAR, BANK_RELEASE} &&
        bank_timer[bank] >= TimerWidth'(2) && 32'(bank_timer[bank]) <= BankDepth + 1;
    assign clear_addr[bank] = BankAddrWidth'(TimerWidth'(BankDepth + 1) - bank_timer[bank]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state[bank] <= BANK_DIRTY;
        bank_timer[bank] <= '0;
      end else begin
        if (bank_timer[bank] != '0) begin
          bank_timer[bank] <= bank_timer[bank] - 1'b1;
        end

        unique case (bank_state[bank])
          BANK_CLEAR, BANK_RELEASE: begin
            if (bank_timer[bank] == TimerWidth'(1)) begin
              bank_state[bank] <= BANK_READY;
            end
          end
          BANK_OPEN: begin
            if (close_now && acc_bank == 1'(bank)) begin
              if (ctx_mask[bank] == '0) begin
                bank_state[bank] <= BANK_RELEASE;
                bank_timer[bank] <= TimerWidth'(ClearLoad);
              end else begin
                bank_state[bank] <= BANK_DRAIN;
                bank_timer[bank] <= TimerWidth'(DrainLoad);
              end
            end
          end
          BANK_DRAIN: begin
            if (drain_done[bank]) begin
              bank_state[bank] <= BANK_READ;
            end
          end
          BANK_READ: begin
            if (readout_done) begin
              bank_state[bank] <= BANK_RELEASE;
              bank_timer[bank] <= TimerWidth'(ClearLoad);
            end
          end
          default: ;
        endcase

        // An enable clears every bank that no readout holds
        if (arm_now && !busy_elsewhere) begin
          bank_state[bank] <= BANK_CLEAR;
          bank_timer[bank] <= TimerWidth'(ClearLoad);
        end
        if (open_now && open_bank == 1'(bank)) begin
          bank_state[bank] <= BANK_OPEN;
        end
      end
    end
  end

  assign readout_start = |drain_done;
  assign readout_bank  = drain_done[1];

  // Contexts
  logic                                readout_bank_q;
  logic [SPEC_BANKS-1:0][Channels-1:0] uncorrectable_found;
  logic [  Channels-1:0]               take_due;
  logic [ TakeDelay-1:0][Channels-1:0] take_delay;

  // A take at sample n pulses at M(n) + s + 18 and counts like a report admitted 15
  // cycles later, which the lanes tag one cycle after that
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      take_delay <= '0;
    end else begin
      take_delay <= {take_delay[TakeDelay-2:0], settings_take};
    end
  end

  assign take_due = take_delay[TakeDelay-1];

  always_comb begin
    uncorrectable_found = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      if (increment_double[lane]) begin
        uncorrectable_found[increment_bank[lane]][lane*SLOTS+32'(increment_slot[lane])] = 1'b1;
      end
    end
    if (readout_double) begin
      uncorrectable_found[readout_bank_q][readout_channel] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctx_mask          <= '0;
      ctx_start         <= '0;
      ctx_sequence      <= '0;
      ctx_length        <= '0;
      ctx_extended      <= '0;
      ctx_settings      <= '0;
      ctx_uncorrectable <= '0;
      readout_bank_q    <= 1'b0;
    end else begin
      ctx_uncorrectable <= ctx_uncorrectable | uncorrectable_found;
      if (state == SPECTRA_OPEN) begin
        ctx_settings[acc_bank] <= ctx_settings[acc_bank] | take_due;
      end
      if (defer_now) begin
        ctx_extended[acc_bank] <= 1'b1;
      end
      if (close_now) begin
        ctx_length[acc_bank] <= length_count;
      end
      if (open_now) begin
        ctx_mask[open_bank]          <= spec_cfg.mask[Channels-1:0];
        ctx_start[open_bank]         <= boundary_time;
        ctx_sequence[open_bank]      <= sequence_next;
        ctx_extended[open_bank]      <= 1'b0;
        ctx_settings[open_bank]      <= '0;
        ctx_uncorrectable[open_bank] <= '0;
      end
      if (readout_start) begin
        readout_bank_q <= readout_bank;
      end
    end
  end

  // Length and live time
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length_count  <= '0;
      live_boundary <= '0;
      live_open     <= '0;
      live_result   <= '0;
    end else begin
      if (open_now) begin
        length_count <= '0;
      end else if (time_code.sample_start && length_count != '1) begin
        length_count <= length_count + 1'b1;
      end
      if (snapshot_now) begin
        live_boundary <= live_count;
      end
      if (open_now) begin
        live_open <= live_boundary;
      end
      if (close_now) begin
        for (int channel = 0; channel < Channels; channel++) begin
          live_result[channel] <= live_boundary[channel] - live_open[channel];
        end
      end
    end
  end

  // Lanes
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    hdq_spectra_lane #(
        .SLOTS(SLOTS),
        .BINS (BINS)
    ) u_lane (
        .clk             (clk),
        .rst_n           (rst_n),
        .report          (report[lane]),
        .acc_open        (state == SPECTRA_OPEN),
        .acc_bank        (acc_bank),
        .acc_mask        (ctx_mask[acc_bank][lane*SLOTS+:SLOTS]),
        .acc_map         (acc_map[lane*SLOTS+:SLOTS]),
        .read_enable     (read_enable[lane]),
        .read_addr       (read_addr),
        .bank_rdata      (bank_rdata[lane]),
        .clear_enable    (clear_enable),
        .clear_addr      (clear_addr),
        .pending         (lane_pending[lane]),
        .counted         (counted[lane]),
        .counted_bank    (counted_bank[lane]),
        .increment_valid (increment_valid[lane]),
        .increment_bank  (increment_bank[lane]),
        .increment_slot  (increment_slot[lane]),
        .increment_single(increment_single[lane]),
        .increment_double(increment_double[lane])
    );
  end

  // Readout
  hdq_spectra_readout #(
      .LANES(LANES),
      .SLOTS(SLOTS),
      .BINS (BINS)
  ) u_readout (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (readout_start),
      .bank           (readout_bank),
      .mask           (ctx_mask[readout_bank]),
      .start_time     (ctx_start[readout_bank_q]),
      .length         (ctx_length[readout_bank_q]),
      .sequence_number(ctx_sequence[readout_bank_q]),
      .extended       (ctx_extended[readout_bank_q]),
      .settings       (ctx_settings[readout_bank_q]),
      .uncorrectable  (ctx_uncorrectable[readout_bank_q]),
      .live           (live_result),
      .read_enable    (read_enable),
      .read_addr      (read_addr),
      .bank_rdata     (bank_rdata),
      .spec_word      (spec_word),
      .spec_ready     (spec_ready),
      .spec_sent      (spec_sent),
      .busy           (readout_busy),
      .done           (readout_done),
      .error_single   (readout_single),
      .error_double   (readout_double),
      .error_channel  (readout_channel)
  );

  // Status
  logic [            SPEC_BANKS-1:0] bank_busy;
  logic [SPEC_ERROR_COUNT_WIDTH-1:0] corrected_now;
  logic [SPEC_ERROR_COUNT_WIDTH-1:0] uncorrectable_now;

  always_comb begin
    for (int bank = 0; bank < SPEC_BANKS; bank++) begin
      bank_busy[bank] = bank_state[bank] inside {BANK_CLEAR, BANK_DRAIN, BANK_READ, BANK_RELEASE};
    end
  end

  always_comb begin
    corrected_now     = SPEC_ERROR_COUNT_WIDTH'(readout_single);
    uncorrectable_now = SPEC_ERROR_COUNT_WIDTH'(readout_double);
    for (int lane = 0; lane < LANES; lane++) begin
      corrected_now += SPEC_ERROR_COUNT_WIDTH'(increment_single[lane]);
      uncorrectable_now += SPEC_ERROR_COUNT_WIDTH'(increment_double[lane]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_status <= '0;
    end else begin
      spec_status.integrating <= state == SPECTRA_OPEN;
      spec_status.readout_busy <= bank_busy != '0;
      spec_status.overrun <= defer_now;
      spec_status.corrected <= corrected_now;
      spec_status.uncorrectable <= uncorrectable_now;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_tag_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted != '0 |-> bank_state[acc_bank] == BANK_OPEN)
  else $error("hdq_spectra: report tagged for a bank that is not open");

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane_check
    a_increment_bank :
    assert property (@(posedge clk) disable iff (!rst_n)
        increment_valid[lane] |->
        bank_state[increment_bank[lane]] inside {BANK_OPEN, BANK_DRAIN})
    else
      $error(
          "hdq_spectra: lane %0d adds to bank %0d, which is neither open nor draining",
          lane,
          increment_bank[lane]
      );
  end

  a_one_open :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(bank_state[0] == BANK_OPEN && bank_state[1] == BANK_OPEN))
  else $error("hdq_spectra: both banks open");

  a_open_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == SPECTRA_OPEN) == (bank_state[acc_bank] == BANK_OPEN))
  else $error("hdq_spectra: integration state and bank %0d disagree", acc_bank);

  a_readout_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      readout_busy |-> bank_state[readout_bank_q] == BANK_READ)
  else $error("hdq_spectra: readout of bank %0d outside its read state", readout_bank_q);

  a_read_idle_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_enable != '0 |-> !pending[readout_bank_q])
  else $error("hdq_spectra: readout of a bank with tagged work pending");

  a_tick_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) ms_tick |-> since_tick == '0)
  else $error("hdq_spectra: ms_tick %0d cycles after the previous one", since_tick);

`endif

  if (SPEC_BANKS != 2) begin : g_banks_check
    $error("hdq_spectra: two banks a lane, not %0d", SPEC_BANKS);
  end

  // Reports tagged for each bank and increments it took, since it opened
`ifndef SYNTHESIS
  int unsigned tagged_total[SPEC_BANKS];
  int unsigned increment_total[SPEC_BANKS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tagged_total    <= '{default: 0};
      increment_total <= '{default: 0};
    end else begin
      for (int bank = 0; bank < SPEC_BANKS; bank++) begin
        int unsigned tagged_now;
        int unsigned increments_now;
        tagged_now     = 0;
        increments_now = 0;
        for (int lane = 0; lane < LANES; lane++) begin
          tagged_now += 32'(counted[lane] && counted_bank[lane] == 1'(bank));
          increments_now += 32'(increment_valid[lane] && increment_bank[lane] == 1'(bank));
        end
        if (open_now && open_bank == 1'(bank)) begin
          tagged_total[bank]    <= tagged_now;
          increment_total[bank] <= increments_now;
        end else begin
          tagged_total[bank]    <= tagged_total[bank] + tagged_now;
          increment_total[bank] <= increment_total[bank] + increments_now;
        end
      end
    end
  end

  logic [SPEC_BANKS-1:0] totals_match;

  always_comb begin
    for (int bank = 0; bank < SPEC_BANKS; bank++) begin
      totals_match[bank] = tagged_total[bank] == increment_total[bank];
    end
  end

  for (genvar bank = 0; bank < SPEC_BANKS; bank++) begin : g_bank_check
    a_increments_match :
    assert property (@(posedge clk) disable iff (!rst_n) drain_done[bank] |-> totals_match[bank])
    else $error("hdq_spectra: bank %0d readout starts before every tagged report is added", bank);

    a_drain_bound :
    assert property (@(posedge clk) disable iff (!rst_n)
        bank_state[bank] == BANK_DRAIN && bank_timer[bank] == '0 |-> !pending[bank])
    else $error("hdq_spectra: bank %0d still has tagged work after the drain time", bank);

    a_clear_idle :
    assert property (@(posedge clk) disable iff (!rst_n) clear_enable[bank] |-> !pending[bank])
    else $error("hdq_spectra: bank %0d cleared with tagged work pending", bank);
  end
`endif

endmodule
