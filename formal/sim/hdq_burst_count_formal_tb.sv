// Random run of the burst count proof harness, so that its properties also run in simulation
module hdq_burst_count_formal_tb;
  import hdq_pkg::*;
  import hdq_burst_pkg::*;

  localparam int unsigned Phases = 150;
  localparam int unsigned SaturatingBin = 17_000;

  logic                                clk;
  logic                                rst_n;
  hdq_burst_cfg_t                      cfg;
  logic                                enable;
  logic                                commit_restart;
  hdq_burst_feed_t [NUM_INSTANCES-1:0] burst_feed;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_burst_count_formal u_harness (
      .clk           (clk),
      .rst_n         (rst_n),
      .cfg           (cfg),
      .enable        (enable),
      .commit_restart(commit_restart),
      .burst_feed    (burst_feed)
  );

  function automatic logic history_differs(input hdq_burst_cfg_t a, input hdq_burst_cfg_t b);
    return a.bin_cycles != b.bin_cycles || a.edges != b.edges || a.ch_mask != b.ch_mask
        || a.exclude_veto != b.exclude_veto || a.tau != b.tau || a.latch != b.latch;
  endfunction

  // Settings as the control unit applies them: a commit waits for the next boundary while
  // enabled and acts at once while disabled
  hdq_burst_cfg_t pending_cfg;
  logic           pending;
  logic           commit;
  hdq_burst_cfg_t commit_cfg;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfg            <= BURST_CFG_RESET;
      pending        <= 1'b0;
      pending_cfg    <= BURST_CFG_RESET;
      commit_restart <= 1'b0;
    end else begin
      commit_restart <= 1'b0;
      if (commit && !enable) begin
        cfg     <= commit_cfg;
        pending <= 1'b0;
      end else if (commit) begin
        pending     <= 1'b1;
        pending_cfg <= commit_cfg;
      end else if (pending && u_harness.boundary_next) begin
        cfg            <= pending_cfg;
        pending        <= 1'b0;
        commit_restart <= history_differs(pending_cfg, cfg);
      end
    end
  end

  // Tallies that show the run reached the cases the properties are about
  int unsigned records;
  int unsigned saturated_records;
  int unsigned restart_records;
  int unsigned live_lost_records;
  int unsigned full_boundaries;
  int unsigned unordered_bins;
  int unsigned enables;
  logic all_valid;
  logic all_valid_last;

  // Reports on all 16 lanes
  always_comb begin
    all_valid = 1'b1;
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        all_valid &= burst_feed[inst].lane[lane].valid;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records           <= 0;
      saturated_records <= 0;
      restart_records   <= 0;
      live_lost_records <= 0;
      full_boundaries   <= 0;
      unordered_bins    <= 0;
      enables           <= 0;
      all_valid_last    <= 1'b0;
    end else begin
      if (u_harness.bin_counts.valid) begin
        records <= records + 1;
        if (u_harness.bin_counts.saturated != '0) saturated_records <= saturated_records + 1;
        if (u_harness.bin_counts.history_restart) restart_records <= restart_records + 1;
        if (u_harness.bin_counts.live_lost != '0) live_lost_records <= live_lost_records + 1;
      end
      all_valid_last <= all_valid;
      if (u_harness.boundary && all_valid && all_valid_last) begin
        full_boundaries <= full_boundaries + 1;
      end
      if (u_harness.boundary && !(cfg.edges[0] <= cfg.edges[1] && cfg.edges[1] <= cfg.edges[2]))
      begin
        unordered_bins <= unordered_bins + 1;
      end
      if (u_harness.bin_start) enables <= enables + 1;
    end
  end

  // Stimulus
  int unsigned density;
  int unsigned veto_weight;
  int unsigned live_weight;
  int unsigned top_bin;
  int unsigned held;
  int unsigned band_zero_run;
  int unsigned length;
  int unsigned commit_at;

  task automatic random_settings(output hdq_burst_cfg_t settings);
    settings = BURST_CFG_RESET;
    settings.bin_cycles = 24'($urandom_range(BIN_CYCLES_MIN, BIN_CYCLES_MIN + 1500));
    for (int edge_index = 0; edge_index < BAND_EDGES; edge_index++) begin
      settings.edges[edge_index] = SPEC_BIN_WIDTH'($urandom_range(0, 80 * (edge_index + 1)));
    end
    if ($urandom_range(0, 3) == 0) begin
      settings.edges = {9'd8, 9'd200, 9'd40};
    end
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      settings.ch_mask[inst] = $urandom_range(0, 1) ? '1 : NUM_CHANNELS'($urandom);
    end
    settings.exclude_veto = 1'($urandom_range(0, 1));
    settings.tau = TAU_WIDTH'($urandom_range(0, 3) == 0 ? 4 : 8);
    settings.min_excess = EXCESS_WIDTH'($urandom);
  endtask

  task automatic drive_feed(input logic all_band_zero);
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      burst_feed[inst].live = $urandom_range(0, 999) >= live_weight;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hdq_burst_report_t entry;
        entry.valid = $urandom_range(0, 99) < density;
        entry.slot  = SLOT_WIDTH'($urandom);
        entry.veto  = $urandom_range(0, 99) < veto_weight;
        entry.bin   = SPEC_BIN_WIDTH'($urandom_range(0, top_bin));
        if (all_band_zero && inst == 0) begin
          entry = '{valid: 1'b1, slot: SLOT_WIDTH'(lane), veto: 1'b0, bin: '0};
        end
        burst_feed[inst].lane[lane] = entry;
      end
    end
  endtask

  task automatic set_enable(input logic value);
    // Register writes change ENABLE no more often than every third cycle
    while (held < 3) begin
      @(negedge clk);
      held++;
      drive_feed(1'b0);
    end
    enable = value;
    held   = 0;
  endtask

  initial begin
    rst_n = 1'b0;
    enable = 1'b0;
    commit = 1'b0;
    commit_cfg = BURST_CFG_RESET;
    burst_feed = '0;
    density = 0;
    veto_weight = 0;
    live_weight = 0;
    top_bin = SPEC_BINS - 1;
    held = 0;
    band_zero_run = 0;

    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Short bins while disabled, then enable
    random_settings(commit_cfg);
    commit = 1'b1;
    @(negedge clk);
    commit = 1'b0;
    held++;
    set_enable(1'b1);

    for (int phase = 0; phase < Phases; phase++) begin
      length      = $urandom_range(500, 6000);
      commit_at   = $urandom_range(0, 2) == 0 ? $urandom_range(0, length) : length;
      density     = $urandom_range(0, 4) == 0 ? 100 : $urandom_range(0, 60);
      veto_weight = $urandom_range(0, 30);
      live_weight = $urandom_range(0, 2) == 0 ? 2 : 0;
      top_bin     = $urandom_range(0, 1) ? SPEC_BINS - 1 : 64;

      // One long bin where instance 0 saturates band 0
      if (phase == Phases / 2 || phase == Phases / 2 + 1) begin
        commit_cfg = cfg;
        commit_cfg.bin_cycles = 24'(SaturatingBin);
        commit_cfg.edges = {9'd128, 9'd32, 9'd8};
        commit_cfg.ch_mask = '1;
        commit = 1'b1;
        @(negedge clk);
        commit = 1'b0;
        held++;
        band_zero_run = 3 * SaturatingBin;
        commit_at = length;
      end

      for (int cycle = 0; cycle < length; cycle++) begin
        @(negedge clk);
        held++;
        commit = 1'b0;
        if (cycle == commit_at) begin
          random_settings(commit_cfg);
          if ($urandom_range(0, 3) == 0) begin
            commit_cfg = cfg;
            commit_cfg.min_excess = EXCESS_WIDTH'($urandom);
          end
          commit = 1'b1;
        end
        drive_feed(band_zero_run != 0);
        if (band_zero_run != 0) band_zero_run--;
      end

      // Now and then a disable of a few cycles or a few hundred
      if ($urandom_range(0, 5) == 0) begin
        set_enable(1'b0);
        repeat ($urandom_range(
            0, 1
        ) ? 2 : $urandom_range(
            3, 300
        )) begin
          @(negedge clk);
          held++;
          drive_feed(1'b0);
        end
        set_enable(1'b1);
      end
    end

    $display("records %0d, saturated %0d, restarts %0d, live gaps %0d", records, saturated_records,
             restart_records, live_lost_records);
    $display("full boundaries %0d, unordered edges %0d, enables %0d", full_boundaries,
             unordered_bins, enables);
    if (records < 60 || saturated_records == 0 || restart_records == 0 || live_lost_records == 0
        || full_boundaries == 0 || unordered_bins == 0 || enables < 3) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
