// Random run of the snapshot proof harness, so that its properties and the unit's own
// assertions also run in simulation
module hdq_snap_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 400_000;
  localparam int unsigned RegionSamples = 32;

  logic                                                   clk;
  // The harness assertions take the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic                                                   rst_n;
  /* verilator lint_on SYNCASYNCNET */
  hdq_snap_cfg_t                                          cfg_in;
  logic                                                   arm_in;
  logic                                                   force_in;
  logic                                                   abort_in;
  hdq_snap_prescale_t                                     prescale_in;
  logic           [NUM_LANES-1:0]                         tap_valid_in;
  logic           [NUM_LANES-1:0][SNAP_SAMPLE_WIDTH-1:0]  tap_value_in;
  hdq_snap_open_t [NUM_LANES-1:0]                         open_in;
  logic                                                   burst_in;
  logic                                                   take_in;
  logic                                                   ready_in;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_snap_formal #(
      .REGION_SAMPLES(RegionSamples)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg_in      (cfg_in),
      .arm_in      (arm_in),
      .force_in    (force_in),
      .abort_in    (abort_in),
      .prescale_in (prescale_in),
      .tap_valid_in(tap_valid_in),
      .tap_value_in(tap_value_in),
      .open_in     (open_in),
      .burst_in    (burst_in),
      .take_in     (take_in),
      .ready_in    (ready_in)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned records = 0;
  int unsigned packets = 0;
  int unsigned cuts_waiting = 0;
  int unsigned cuts_at_once = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      records <= records + 32'(u_harness.u_dut.readout_start);
      packets <= packets + 32'(u_harness.wave_sent);
      if (u_harness.protect && u_harness.command && !u_harness.wait_packet) begin
        if (u_harness.on_stream) cuts_waiting <= cuts_waiting + 1;
        else cuts_at_once <= cuts_at_once + 1;
      end
    end
  end

  // Settings within the COMMIT rules, scaled to the small ring
  hdq_snap_cfg_t cfg_next;

  task automatic commit_settings();
    int length;
    length = 2 * $urandom_range(RegionSamples / 2, 1);
    cfg_next = SNAP_CFG_RESET;
    cfg_next.mode = snap_mode_e'($urandom_range(2, $urandom_range(3) == 0 ? 0 : 1));
    cfg_next.tap = snap_tap_e'($urandom_range(3));
    cfg_next.burst_source = $urandom_range(1);
    cfg_next.trig_mask = 16'($urandom);
    cfg_next.prescale = 16'($urandom_range(3, 1));
    cfg_next.length = SNAP_LENGTH_WIDTH'(length);
    cfg_next.pre = SNAP_PRE_WIDTH'($urandom_range(length < RegionSamples / 4 ? length :
                                                RegionSamples / 4));
    for (int capture = 0; capture < SNAP_CHANNELS; capture++) begin
      cfg_next.capture[capture].enable  = $urandom_range(1);
      cfg_next.capture[capture].channel = 4'($urandom);
    end
    cfg_next.capture[$urandom_range(SNAP_CHANNELS-1)].enable = 1'b1;
  endtask

  initial begin
    int seed;
    int ready_percent;
    int hold_left;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    arm_in = 1'b0;
    force_in = 1'b0;
    abort_in = 1'b0;
    tap_valid_in = '1;
    tap_value_in = '0;
    open_in = '0;
    burst_in = 1'b0;
    take_in = 1'b0;
    ready_in = 1'b0;
    ready_percent = 80;
    // The active prescale leaves reset at its reset value, as control's does
    commit_settings();
    cfg_in = cfg_next;
    cfg_in.prescale = SNAP_CFG_RESET.prescale;
    prescale_in = '{start: 1'b0, value: cfg_in.prescale};
    hold_left = 0;
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      // A COMMIT that changes the prescale starts the unit's count and takes effect after
      // the hold of control
      prescale_in.start = 1'b0;
      if (hold_left != 0) begin
        hold_left--;
        if (hold_left == 0) cfg_in = cfg_next;
      end else if ($urandom_range(2000) == 0) begin
        commit_settings();
        if (cfg_next.prescale != cfg_in.prescale) begin
          prescale_in = '{start: 1'b1, value: cfg_next.prescale};
          hold_left   = SNAP_PRESCALE_HOLD_CYCLES + 2;
        end else begin
          cfg_in = cfg_next;
        end
      end
      if ($urandom_range(3000) == 0) ready_percent = $urandom_range(100, 5);
      arm_in = $urandom_range(700) == 0;
      abort_in = $urandom_range(1500) == 0;
      force_in = $urandom_range(60) == 0;
      burst_in = $urandom_range(300) == 0;
      take_in = $urandom_range(3) != 0;
      ready_in = $urandom_range(99) < ready_percent;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        tap_valid_in[lane] = $urandom_range(500) != 0;
        tap_value_in[lane] = 16'($urandom);
        open_in[lane].valid = $urandom_range(40) == 0;
        open_in[lane].slot = SLOT_WIDTH'($urandom);
        open_in[lane].lag = QUAL_WIDTH'($urandom_range(2));
      end
    end

    $display("records %0d, packets %0d, cuts waiting for a packet %0d, cuts at once %0d", records,
             packets, cuts_waiting, cuts_at_once);
    if (records < 20 || packets < 20 || cuts_waiting == 0 || cuts_at_once == 0) begin
      $error("the run did not reach enough records, packets and cuts");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
