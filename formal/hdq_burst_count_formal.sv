// Proof harness of the burst count unit: every feed report counted once, in the bin of its cycle

// The proofs check each invariant on the state of the same cycle, so that one step of
// induction is enough. Simulation runs them as concurrent assertions.
`ifdef FORMAL
`define HDQ_COUNT_CHECK(name, expression) \
  always_comb if (rst_n) name : assert (expression);
`else
`define HDQ_COUNT_CHECK(name, expression) \
  name : assert property (@(posedge clk) disable iff (!rst_n) expression);
`endif

module hdq_burst_count_formal
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
#(
    // Shortest bin the settings may ask for, below the register's range only for covers
    parameter int unsigned BIN_CYCLES_LEAST = BIN_CYCLES_MIN
) (
    input logic                                clk,
    input logic                                rst_n,
    input hdq_burst_cfg_t                      cfg,
    input logic                                enable,
    input logic                                commit_restart,
    input hdq_burst_feed_t [NUM_INSTANCES-1:0] burst_feed
);

  localparam int unsigned CountMax = (1 << BIN_COUNT_WIDTH) - 1;
  localparam int unsigned AddWidth = $clog2(NUM_LANES + 1);

  typedef logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][BIN_COUNT_WIDTH-1:0] counts_t;
  typedef logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0] flags_t;

  logic                               boundary_next;
  logic           [NUM_INSTANCES-1:0] live_now;
  hdq_burst_bin_t                     bin_counts;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  hdq_burst_count u_dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .enable        (enable),
      .commit_restart(commit_restart),
      .burst_feed    (burst_feed),
      .boundary_next (boundary_next),
      .live_now      (live_now),
      .bin_counts    (bin_counts)
  );

  // Bins of the specification: bin 0 starts in the first enabled cycle, and bin n + 1
  // starts BIN_CYCLES of bin n later
  logic                        active;
  logic [BIN_CYCLES_WIDTH-1:0] phase;
  logic [BIN_CYCLES_WIDTH-1:0] length;
  logic [BIN_NUMBER_WIDTH-1:0] number;
  logic                        bin_start;
  logic                        boundary;
  logic                        new_bin;
  logic [BIN_CYCLES_WIDTH-1:0] phase_now;
  logic [BIN_CYCLES_WIDTH-1:0] length_now;

  assign bin_start  = enable && !active;
  assign boundary   = enable && active && phase + 1'b1 == length;
  assign new_bin    = bin_start || boundary;
  assign phase_now  = new_bin ? '0 : phase + 1'b1;
  assign length_now = new_bin ? cfg.bin_cycles : length;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
      phase  <= '0;
      length <= '0;
      number <= '0;
    end else if (!enable) begin
      active <= 1'b0;
      phase  <= '0;
      length <= '0;
      number <= '0;
    end else begin
      active <= 1'b1;
      phase  <= phase_now;
      length <= length_now;
      if (boundary) begin
        number <= number + 1'b1;
      end
    end
  end

  // Environment: legal settings, changed only at a boundary or in a disabled cycle, the restart
  // pulse only in a boundary cycle, and ENABLE held for three cycles after a change, as
  // register writes with their wait state come no faster
  hdq_burst_cfg_t       cfg_last;
  logic           [2:0] enable_last;

  always_ff @(posedge clk) begin
    cfg_last <= cfg;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      enable_last <= '0;
    end else begin
      enable_last <= {enable_last[1:0], enable};
    end
  end

  m_bin_cycles :
  assume property (@(posedge clk) disable iff (!rst_n)
      32'(cfg.bin_cycles) >= BIN_CYCLES_LEAST && 32'(cfg.bin_cycles) <= BIN_CYCLES_MAX);
  m_cfg_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      cfg == cfg_last || !enable || !enable_last[0] || boundary);
  m_restart_at_boundary :
  assume property (@(posedge clk) disable iff (!rst_n) !commit_restart || boundary);
  m_enable_spacing :
  assume property (@(posedge clk) disable iff (!rst_n)
      enable == enable_last[0] || enable_last[0] == enable_last[1] && enable_last[1] == enable_last[2]);

  // Reports of this cycle by instance and band, from the settings in force
  logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][AddWidth-1:0] added;

  always_comb begin
    added = '0;
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hdq_burst_report_t report;
        int unsigned channel;
        int unsigned band;
        report = burst_feed[inst].lane[lane];
        channel = lane * NUM_SLOTS + 32'(report.slot);
        band = 32'(report.bin >= cfg.edges[0]) + 32'(report.bin >= cfg.edges[1])
            + 32'(report.bin >= cfg.edges[2]);
        if (report.valid && cfg.ch_mask[inst][channel] && !(cfg.exclude_veto && report.veto)) begin
          added[inst][band] = added[inst][band] + 1'b1;
        end
      end
    end
  end

  // Shadow count of the bin so far and its live flags
  counts_t                     shadow;
  logic    [NUM_INSTANCES-1:0] shadow_live_lost;
  counts_t                     shadow_next;
  flags_t                      shadow_saturated;

  always_comb begin
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      for (int band = 0; band < BURST_BANDS; band++) begin
        int unsigned sum;
        sum = (new_bin ? 0 : 32'(shadow[inst][band])) + 32'(added[inst][band]);
        shadow_next[inst][band] = sum > CountMax ? BIN_COUNT_WIDTH'(CountMax) : BIN_COUNT_WIDTH'(sum);
        shadow_saturated[inst][band] = 32'(shadow[inst][band]) == CountMax;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow           <= '0;
      shadow_live_lost <= '0;
    end else if (!enable) begin
      shadow           <= '0;
      shadow_live_lost <= '0;
    end else begin
      shadow <= shadow_next;
      for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
        shadow_live_lost[inst] <= (!new_bin && shadow_live_lost[inst]) || !burst_feed[inst].live;
      end
    end
  end

  // Record of each ending bin, due COUNT_LATENCY cycles after its boundary
  hdq_burst_bin_t ended;
  hdq_burst_bin_t [COUNT_LATENCY-1:0] expected;

  always_comb begin
    ended                 = '0;
    ended.valid           = boundary;
    ended.number          = number;
    ended.live_lost       = shadow_live_lost;
    ended.history_restart = commit_restart;
    ended.saturated       = shadow_saturated;
    ended.counts          = shadow;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expected <= '0;
    end else if (!enable) begin
      expected <= '0;
    end else begin
      expected[0] <= ended;
      for (int stage = 1; stage < COUNT_LATENCY; stage++) begin
        expected[stage] <= expected[stage-1];
      end
    end
  end

  // Properties
  hdq_burst_bin_t due_record;

  assign due_record = expected[COUNT_LATENCY-1];

  `HDQ_COUNT_CHECK(a_boundary_next, boundary_next == (enable && phase_now + 1'b1 == length_now))
  `HDQ_COUNT_CHECK(a_bin_valid, !enable || bin_counts.valid == due_record.valid)
  `HDQ_COUNT_CHECK(a_bin_record, !enable || !bin_counts.valid || bin_counts == due_record)

  // State the induction needs: the bin timer against the model's bins, and the counters,
  // live flags and bin number against the model two cycles back, as the unit's counters
  // trail the port by its two stages
  counts_t [1:0]                       shadow_last;
  logic    [1:0][   NUM_INSTANCES-1:0] live_lost_last;
  logic    [1:0][BIN_NUMBER_WIDTH-1:0] number_last;
  logic                                due;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_last    <= '0;
      live_lost_last <= '0;
      number_last    <= '0;
    end else begin
      shadow_last    <= {shadow_last[0], shadow};
      live_lost_last <= {live_lost_last[0], shadow_live_lost};
      number_last    <= {number_last[0], number};
    end
  end

  assign due = active && phase + 1'b1 == length;

  logic model_bin_ok;
  logic model_idle_ok;
  logic position_ok;

  always_comb begin
    model_bin_ok = !active || 32'(length) >= BIN_CYCLES_LEAST && 32'(length) <= BIN_CYCLES_MAX
        && phase < length && cfg_last.bin_cycles == length;
    model_idle_ok = active || phase == '0 && number == '0 && shadow == '0
        && shadow_live_lost == '0 && expected == '0;
    if (active && !due) begin
      position_ok = u_dut.position == phase + BIN_CYCLES_WIDTH'(3);
    end else begin
      position_ok = u_dut.position == BIN_CYCLES_WIDTH'(2);
    end
  end

  `HDQ_COUNT_CHECK(a_model_bin, model_bin_ok)
  `HDQ_COUNT_CHECK(a_model_idle, model_idle_ok)
  `HDQ_COUNT_CHECK(a_enable_history, active == enable_last[0])
  `HDQ_COUNT_CHECK(a_timer_position, position_ok)
  `HDQ_COUNT_CHECK(a_timer_soon, u_dut.boundary_soon == (active && phase + 2'd2 == length))
  `HDQ_COUNT_CHECK(a_counts, u_dut.counts == shadow_last[1])
  `HDQ_COUNT_CHECK(a_live_lost, u_dut.live_lost == live_lost_last[1])
  `HDQ_COUNT_CHECK(a_bin_number, u_dut.bin_number == number_last[1])

  // Reached cases
  logic [NUM_INSTANCES-1:0] boundary_reports;

  always_comb begin
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      boundary_reports[inst] = boundary && added[inst] != '0;
    end
  end

  c_boundary_report :
  cover property (@(posedge clk) disable iff (!rst_n) boundary && boundary_reports != '0);
  c_second_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      bin_counts.valid && bin_counts.number == 32'd1 && bin_counts.counts != '0);
  c_restart_record :
  cover property (@(posedge clk) disable iff (!rst_n)
      bin_counts.valid && bin_counts.history_restart && bin_counts.live_lost != '0);

  logic unused;
  assign unused = ^{live_now, cfg_last};

endmodule

`undef HDQ_COUNT_CHECK
