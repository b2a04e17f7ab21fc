// Band counts of the four instances' feeds over base bins.
// The feeds are registered at the port, sorted into bands and masked with the settings of
// the cycle in which the port sampled them, and summed into 16 saturating counters. A bin
// timer marks every boundary one cycle ahead. Two cycles after a boundary the counters
// hold the finished bin, which goes to the engine as they restart with the boundary
// cycle's entries.
module hdq_burst_count
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hdq_burst_cfg_t cfg,
    input logic           enable,
    input logic           commit_restart,

    input hdq_burst_feed_t [NUM_INSTANCES-1:0] burst_feed,

    output logic                               boundary_next,
    output logic           [NUM_INSTANCES-1:0] live_now,
    output hdq_burst_bin_t                     bin_counts
);

  localparam int unsigned IncrementWidth = $clog2(NUM_LANES + 1);
  localparam int unsigned PositionWidth = BIN_CYCLES_WIDTH;

  // The position is 2 in the first cycle of a bin, so it reaches BIN_CYCLES two cycles
  // before the boundary and the registered compare marks the cycle before it
  localparam logic [PositionWidth-1:0] PositionStart = PositionWidth'(2);

  typedef logic [BIN_COUNT_WIDTH-1:0] count_t;
  typedef logic [IncrementWidth-1:0] increment_t;

  // Counting settings of one port cycle
  typedef struct packed {
    logic [BAND_EDGES-1:0][SPEC_BIN_WIDTH-1:0]  edges;
    logic [NUM_INSTANCES-1:0][NUM_CHANNELS-1:0] ch_mask;
    logic                                       exclude_veto;
  } count_cfg_t;

  function automatic logic [BAND_WIDTH-1:0] band_of(
      input logic [SPEC_BIN_WIDTH-1:0] bin, input logic [BAND_EDGES-1:0][SPEC_BIN_WIDTH-1:0] edges);
    logic [BAND_WIDTH-1:0] index;
    index = '0;
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
      index = index + BAND_WIDTH'(bin >= edges[edge_index]);
    end
    return index;
  endfunction

  // Bin timer
  logic [PositionWidth-1:0] position;
  logic                     boundary_soon;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      position      <= PositionStart;
      boundary_soon <= 1'b0;
    end else begin
      if (!enable || boundary_next) begin
        position <= PositionStart;
      end else begin
        position <= position + 1'b1;
      end
      boundary_soon <= enable && !boundary_soon && position >= cfg.bin_cycles;
    end
  end

  assign boundary_next = boundary_soon && enable;

  // Input register
  //
  // An entry is counted with the settings of the cycle in which the port sampled it, so the
  // settings, enable and boundary travel with the entries. A commit that becomes active in
  // boundary cycle B then counts the entry of B with the new set and that of B - 1 with
  // the old one, although the entry of B - 1 is only decoded in B.
  hdq_burst_feed_t [NUM_INSTANCES-1:0] feed_q;
  count_cfg_t                          settings_q;
  logic                                boundary;
  logic                                stage1_enable;
  logic                                stage1_boundary;
  logic                                stage1_commit_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_q                <= '0;
      settings_q            <= '0;
      boundary              <= 1'b0;
      stage1_enable         <= 1'b0;
      stage1_boundary       <= 1'b0;
      stage1_commit_restart <= 1'b0;
    end else begin
      feed_q                  <= burst_feed;
      settings_q.edges        <= cfg.edges;
      settings_q.ch_mask      <= cfg.ch_mask;
      settings_q.exclude_veto <= cfg.exclude_veto;
      boundary                <= boundary_next;
      stage1_enable           <= enable;
      stage1_boundary         <= boundary;
      stage1_commit_restart   <= commit_restart;
    end
  end

  always_comb begin
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      live_now[instance_index] = feed_q[instance_index].live;
    end
  end

  // Bands, masks and sums per instance and band
  increment_t [NUM_INSTANCES-1:0][BURST_BANDS-1:0]                 increment;
  logic       [NUM_INSTANCES-1:0][  NUM_LANES-1:0]                 counted;
  logic       [NUM_INSTANCES-1:0][  NUM_LANES-1:0][BAND_WIDTH-1:0] band;

  always_comb begin
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hdq_burst_report_t entry;
        logic [CHANNEL_WIDTH-1:0] channel;
        entry = feed_q[instance_index].lane[lane];
        channel = CHANNEL_WIDTH'(lane * NUM_SLOTS) + CHANNEL_WIDTH'(entry.slot);
        counted[instance_index][lane] = entry.valid && stage1_enable &&
            settings_q.ch_mask[instance_index][channel] &&
            !(settings_q.exclude_veto && entry.veto);
        band[instance_index][lane] = band_of(entry.bin, settings_q.edges);
      end
      for (int band_index = 0; band_index < BURST_BANDS; band_index++) begin
        increment[instance_index][band_index] = '0;
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          increment[instance_index][band_index] += increment_t'(counted[instance_index][lane] &&
              band[instance_index][lane] == BAND_WIDTH'(band_index));
        end
      end
    end
  end

  increment_t [NUM_INSTANCES-1:0][BURST_BANDS-1:0] increment_q;
  logic       [NUM_INSTANCES-1:0]                  stage2_live;
  logic                                            stage2_enable;
  logic                                            stage2_boundary;
  logic                                            stage2_commit_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      increment_q           <= '0;
      stage2_live           <= '0;
      stage2_enable         <= 1'b0;
      stage2_boundary       <= 1'b0;
      stage2_commit_restart <= 1'b0;
    end else begin
      increment_q           <= increment;
      stage2_live           <= live_now;
      stage2_enable         <= stage1_enable;
      stage2_boundary       <= stage1_boundary;
      stage2_commit_restart <= stage1_commit_restart;
    end
  end

  // Bin counters
  //
  // In the stage of a boundary cycle's entries the counters still hold the bin that
  // ended, so they are handed over as they are and restart from that cycle's sums.
  count_t [   NUM_INSTANCES-1:0][BURST_BANDS-1:0] counts;
  logic   [   NUM_INSTANCES-1:0]                  live_lost;
  logic   [BIN_NUMBER_WIDTH-1:0]                  bin_number;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counts     <= '0;
      live_lost  <= '0;
      bin_number <= '0;
    end else if (!stage2_enable) begin
      counts     <= '0;
      live_lost  <= '0;
      bin_number <= '0;
    end else begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int band_index = 0; band_index < BURST_BANDS; band_index++) begin
          counts[instance_index][band_index] <= saturating#(BIN_COUNT_WIDTH, IncrementWidth)::add(
              stage2_boundary ? '0 : counts[instance_index][band_index],
              increment_q[instance_index][band_index]
          );
        end
      end
      live_lost <= (stage2_boundary ? '0 : live_lost) | ~stage2_live;
      if (stage2_boundary) begin
        bin_number <= bin_number + 1'b1;
      end
    end
  end

  always_comb begin
    bin_counts.valid           = stage2_enable && stage2_boundary;
    bin_counts.number          = bin_number;
    bin_counts.live_lost       = live_lost;
    bin_counts.history_restart = stage2_commit_restart;
    bin_counts.counts          = counts;
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      for (int band_index = 0; band_index < BURST_BANDS; band_index++) begin
        bin_counts.saturated[instance_index][band_index] = counts[instance_index][band_index] == '1;
      end
    end
  end

  logic unused_settings;
  assign unused_settings = ^{
    cfg.tau,
    cfg.latch,
    cfg.level_en,
    cfg.range_en,
    cfg.inst_en,
    cfg.min_detectors,
    cfg.ranges,
    cfg.min_excess,
    cfg.holdoff,
    cfg.k2
  };

`ifndef SYNTHESIS
  // Reference sums of the entries at the port, with that cycle's settings
  logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][IncrementWidth-1:0] port_sums;
  logic [NUM_INSTANCES-1:0][IncrementWidth-1:0] port_entries;

  always_comb begin
    port_sums = '0;
    port_entries = '0;
    for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hdq_burst_report_t entry;
        int edges_below;
        entry = burst_feed[instance_index].lane[lane];
        edges_below = 0;
        for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
          if (entry.bin >= cfg.edges[edge_index]) begin
            edges_below++;
          end
        end
        if (enable && entry.valid && cfg.ch_mask[instance_index][lane*NUM_SLOTS+int'(entry.slot)] &&
            !(cfg.exclude_veto && entry.veto)) begin
          port_sums[instance_index][edges_below]++;
          port_entries[instance_index]++;
        end
      end
    end
  end

  function automatic int reference_count(input int base, input int sum);
    return (base + sum > int'(count_t'('1))) ? int'(count_t'('1)) : base + sum;
  endfunction

  // Cycles since the last bin start
  logic [PositionWidth:0] bin_age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bin_age <= '0;
    end else if (!enable) begin
      bin_age <= '0;
    end else if (boundary) begin
      bin_age <= (PositionWidth + 1)'(1);
    end else if (bin_age <= (PositionWidth + 1)'(BIN_CYCLES_MAX)) begin
      bin_age <= bin_age + 1'b1;
    end
  end

  a_boundary_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      boundary |-> bin_age == (PositionWidth + 1)'($past(
      cfg.bin_cycles
  )))
  else
    $error(
        "hdq_burst_count: bin of %0d cycles with BIN_CYCLES %0d", bin_age, $past(cfg.bin_cycles)
    );

  a_bin_ends :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      enable
  ) && bin_age == (PositionWidth + 1)'($past(
      cfg.bin_cycles
  )) |-> boundary)
  else $error("hdq_burst_count: bin ran past BIN_CYCLES");

  // Bins ended since the enable, counted at the boundaries themselves
  logic [BIN_NUMBER_WIDTH-1:0] bins_ended;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bins_ended <= '0;
    end else if (!enable) begin
      bins_ended <= '0;
    end else if (boundary) begin
      bins_ended <= bins_ended + 1'b1;
    end
  end

  // A bin goes to the engine COUNT_LATENCY cycles after the boundary that ends it, with its
  // number since the enable. A disable in between clears the reference first, so the check
  // waits for a cycle whose previous one was enabled.
  a_bin_valid_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) bin_counts.valid && $past(
      enable
  ) |-> $past(
      enable, COUNT_LATENCY
  ) && $past(
      boundary, COUNT_LATENCY
  ) && bin_counts.number == bins_ended - 1'b1)
  else
    $error(
        "hdq_burst_count: bin %0d handed over after %0d bins ended", bin_counts.number, bins_ended
    );

  for (genvar instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin : g_assert
    a_one_band_each :
    assert property (@(posedge clk) disable iff (!rst_n)
        increment_q[instance_index][0] + increment_q[instance_index][1] +
        increment_q[instance_index][2] + increment_q[instance_index][3] ==
        $past(
        port_entries[instance_index], 2
    ))
    else
      $error(
          "hdq_burst_count: entries of instance %0d not summed into exactly one band",
          instance_index
      );

    for (genvar band_index = 0; band_index < BURST_BANDS; band_index++) begin : g_band
      // Each counted entry adds one to the counter of its band, in the bin of its port cycle
      a_entry_counted :
      assert property (@(posedge clk) disable iff (!rst_n) $past(
          stage2_enable
      ) |-> int'(counts[instance_index][band_index]) == reference_count(
          $past(
              stage2_boundary
          ) ? 0 : int'($past(
              counts[instance_index][band_index]
          )),
          int'($past(
              port_sums[instance_index][band_index], 3))
      ))
      else
        $error(
            "hdq_burst_count: count of instance %0d band %0d is %0d",
            instance_index,
            band_index,
            counts[instance_index][band_index]
        );

      a_count_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n)
          stage2_enable && !stage2_boundary |=>
          counts[instance_index][band_index] >= $past(
          counts[instance_index][band_index]
      ))
      else
        $error(
            "hdq_burst_count: count of instance %0d band %0d wrapped", instance_index, band_index
        );
    end
  end
`endif

endmodule
