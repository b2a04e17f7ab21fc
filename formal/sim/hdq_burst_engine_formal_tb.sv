// Random run of the burst engine proof harness, so that its properties also run in simulation
module hdq_burst_engine_formal_tb;
  import hdq_pkg::*;
  import hdq_burst_pkg::*;

  localparam int unsigned Bins = 170;
  localparam int unsigned Base = 100;

  logic                                                                      clk;
  logic                                                                      rst_n;
  hdq_burst_cfg_t                                                            cfg;
  logic                                                                      enable;
  logic                                                                      boundary_request;
  logic           [ NUM_INSTANCES-1:0][BURST_BANDS-1:0][BIN_COUNT_WIDTH-1:0] counts;
  logic           [ NUM_INSTANCES-1:0]                                       live_lost;
  logic                                                                      history_restart;
  logic           [INSTANCE_WIDTH-1:0]                                       watch_instance;
  logic           [    BAND_WIDTH-1:0]                                       watch_band;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_burst_engine_formal u_harness (
      .clk             (clk),
      .rst_n           (rst_n),
      .cfg             (cfg),
      .enable          (enable),
      .boundary_request(boundary_request),
      .counts          (counts),
      .live_lost       (live_lost),
      .history_restart (history_restart),
      .watch_instance  (watch_instance),
      .watch_band      (watch_band)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned results;
  int unsigned triggers;
  int unsigned holdoff_edges;
  int unsigned retriggers_blocked;
  int unsigned window_checks;
  logic [3:0] levels_checked;
  int unsigned enables;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      results            <= 0;
      triggers           <= 0;
      holdoff_edges      <= 0;
      retriggers_blocked <= 0;
      window_checks      <= 0;
      levels_checked     <= '0;
      enables            <= 0;
    end else begin
      if (u_harness.result.valid) results <= results + 1;
      if (u_harness.triggered) begin
        triggers <= triggers + 1;
        if (u_harness.have_trigger && 32'(u_harness.gap) == 32'(u_harness.last_holdoff) + 1) begin
          holdoff_edges <= holdoff_edges + 1;
        end
      end
      if (u_harness.u_test.group_last && u_harness.u_test.verdict_tag.group
          && u_harness.u_test.pass_holdoff
          && u_harness.u_test.pass_count >= cfg.min_detectors) begin
        retriggers_blocked <= retriggers_blocked + 1;
      end
      if (u_harness.test_slot && u_harness.test_level < 4 && u_harness.steps(
              32'(u_harness.test_level), u_harness.pass_bin
          )) begin
        window_checks <= window_checks + 1;
        levels_checked[u_harness.test_level[1:0]] <= 1'b1;
      end
      if (u_harness.bin_start) enables <= enables + 1;
    end
  end

  // Settings that trigger often: short warm-up, a low threshold and short hold-offs
  task automatic random_settings(output hdq_burst_cfg_t settings);
    settings = BURST_CFG_RESET;
    settings.tau = TAU_WIDTH'($urandom_range(0, 2));
    settings.latch = LATCH_WIDTH'($urandom_range(2, 4));
    settings.level_en = BURST_LEVELS'((1 << (settings.latch + 1)) - 1);
    settings.min_detectors = DETECTOR_WIDTH'($urandom_range(1, 2));
    settings.min_excess = EXCESS_WIDTH'($urandom_range(1, 20));
    settings.holdoff = HOLDOFF_WIDTH'($urandom_range(0, 6));
    for (int level = 0; level < BURST_LEVELS; level++) begin
      settings.k2[level] = K2_WIDTH'($urandom_range(16, 400));
    end
  endtask

  // Stimulus, one decision a clock edge for the next cycle
  int unsigned bin_left;
  int unsigned enable_held;
  int unsigned bins_done;
  int unsigned burst_left;
  logic [NUM_INSTANCES-1:0] burst_mask;
  logic enable_next;
  logic boundary_next;
  logic commit_pending;
  hdq_burst_cfg_t commit_cfg;

  task automatic new_counts();
    if (burst_left == 0 && $urandom_range(0, 9) == 0) begin
      burst_left = $urandom_range(2, 24);
      burst_mask = NUM_INSTANCES'($urandom_range(1, 15));
    end
    for (int inst = 0; inst < NUM_INSTANCES; inst++) begin
      for (int band = 0; band < BURST_BANDS; band++) begin
        int unsigned count;
        count = Base + $urandom_range(0, 20);
        if (burst_left != 0 && burst_mask[inst]) count = 3 * count;
        if ($urandom_range(0, 199) == 0) count = 65535;
        counts[inst][band] <= BIN_COUNT_WIDTH'(count);
      end
    end
    if (burst_left != 0) burst_left--;
    live_lost <= $urandom_range(0, 79) == 0 ? NUM_INSTANCES'($urandom) : '0;
    history_restart <= $urandom_range(0, 149) == 0;
  endtask

  initial begin
    rst_n = 1'b0;
    cfg = BURST_CFG_RESET;
    enable = 1'b0;
    boundary_request = 1'b0;
    counts = '0;
    live_lost = '0;
    history_restart = 1'b0;
    watch_instance = INSTANCE_WIDTH'($urandom);
    watch_band = BAND_WIDTH'($urandom);
    bin_left = 0;
    enable_held = 0;
    bins_done = 0;
    burst_left = 0;
    burst_mask = '0;
    commit_pending = 1'b0;
    commit_cfg = BURST_CFG_RESET;
    random_settings(cfg);

    repeat (3) @(posedge clk);
    rst_n <= 1'b1;

    while (bins_done < Bins) begin
      @(posedge clk);
      enable_held++;

      // ENABLE: on after reset, and now and then off for a few cycles or a few hundred
      enable_next = enable;
      if (!enable && enable_held >= 3 && (bins_done == 0 || enable_held >= 200 || $urandom_range(
              0, 99
          ) == 0)) begin
        enable_next = 1'b1;
      end else if (enable && enable_held >= 3 && $urandom_range(0, 200_000) == 0) begin
        enable_next = 1'b0;
      end
      if (enable_next != enable) enable_held = 0;

      // Bins of 4,096 to 4,200 cycles from the first enabled cycle
      boundary_next = 1'b0;
      if (!enable_next) begin
        bin_left = 0;
      end else if (!enable) begin
        bin_left = $urandom_range(BIN_CYCLES_MIN, BIN_CYCLES_MIN + 104);
      end else begin
        bin_left--;
        if (bin_left == 0) begin
          boundary_next = 1'b1;
          bin_left = $urandom_range(BIN_CYCLES_MIN, BIN_CYCLES_MIN + 104);
          bins_done++;
        end
      end

      // A commit now and then, applied at a boundary or at once while disabled
      if (!commit_pending && $urandom_range(0, 40_000) == 0) begin
        random_settings(commit_cfg);
        commit_pending = 1'b1;
      end
      if (commit_pending && (boundary_next || !enable_next)) begin
        cfg <= commit_cfg;
        commit_pending = 1'b0;
      end

      // Counts of the bin, presented when they arrive
      if (boundary_next) new_counts();

      enable <= enable_next;
      boundary_request <= boundary_next;
    end

    repeat (RESULT_LATENCY + 4) @(posedge clk);
    $display("results %0d, triggers %0d, triggers right after a hold-off %0d", results, triggers,
             holdoff_edges);
    $display("fires held off %0d, window checks %0d, levels %b, enables %0d", retriggers_blocked,
             window_checks, levels_checked, enables);
    if (results < Bins - 20 || triggers < 5 || holdoff_edges == 0 || retriggers_blocked == 0
        || levels_checked != '1 || enables < 2) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
