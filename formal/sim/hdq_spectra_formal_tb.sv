// Random run of the spectra proof harness, every bin watched, so that its properties and the
// unit's own assertions also run in simulation
module hdq_spectra_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 1_000_000;
  localparam int unsigned Slots = 4;
  localparam int unsigned Bins = 16;
  localparam int unsigned PeriodMax = 3;

  logic                                                        clk;
  // The harness assertions take the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic                                                        rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                                                        tick_in;
  logic                                                        time_set_in;
  logic              [      TIME_WIDTH-1:0]                    time_load_in;
  logic                                                        report_in;
  event_class_e                                                class_in;
  logic              [    ENERGY_WIDTH-1:0]                    energy_in;
  logic              [                 5:0]                    flags_in;
  logic              [           Slots-1:0]                    take_in;
  logic              [           Slots-1:0][COUNTER_WIDTH-1:0] live_in;
  logic                                                        enable_in;
  logic              [ENG_PERIOD_WIDTH-1:0]                    period_in;
  logic              [           Slots-1:0]                    mask_in;
  hdq_spec_bin_cfg_t [           Slots-1:0]                    map_in;
  logic                                                        ready_in;
  logic                                                        sent_in;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_spectra_formal #(
      .SLOTS     (Slots),
      .BINS      (Bins),
      .COUNT_BITS(16),
      .REPORT_GAP(16),
      .TICK_GAP  (40),
      .PERIOD_MAX(PeriodMax),
      .WATCH_ALL (1'b1)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .tick_in     (tick_in),
      .time_set_in (time_set_in),
      .time_load_in(time_load_in),
      .report_in   (report_in),
      .class_in    (class_in),
      .energy_in   (energy_in),
      .flags_in    (flags_in),
      .take_in     (take_in),
      .live_in     (live_in),
      .enable_in   (enable_in),
      .period_in   (period_in),
      .mask_in     (mask_in),
      .map_in      (map_in),
      .ready_in    (ready_in),
      .sent_in     (sent_in),
      .watch_slot  ('0),
      .watch_bin   ('0)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned counted = 0;
  int unsigned at_swap = 0;
  int unsigned bins_checked = 0;
  int unsigned packets = 0;
  int unsigned extended = 0;
  int unsigned settings = 0;
  int unsigned stops = 0;
  int unsigned enabled_while_reading = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      counted <= counted + 32'(u_harness.admitted_counted);
      at_swap <= at_swap + 32'(u_harness.admitted_counted && u_harness.open_now);
      if (u_harness.spec_ready && u_harness.read_active) begin
        if (u_harness.expected_watched && u_harness.expected_count != 0)
          bins_checked <= bins_checked + 1;
        if (u_harness.spec_word.last) begin
          packets  <= packets + 1;
          extended <= extended + 32'(u_harness.spec_word.data[2]);
          settings <= settings + 32'(u_harness.spec_word.data[0]);
        end
      end
      stops <= stops + 32'(u_harness.close_now && !u_harness.open_now);
      enabled_while_reading <= enabled_while_reading +
          32'(u_harness.arm_now && u_harness.bank_reading != '0);
    end
  end

  // Sink speed, changed now and then, so that some readouts outlast their integration
  int unsigned ready_percent = 90;

  task automatic commit_settings();
    period_in = ENG_PERIOD_WIDTH'($urandom_range(PeriodMax, 1));
    mask_in   = $urandom_range(3) == 0 ? Slots'($urandom) : '1;
    for (int slot = 0; slot < Slots; slot++) begin
      map_in[slot].offset = 16'($urandom_range(400));
      map_in[slot].shift  = 4'($urandom_range(9, 5));
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    tick_in = 1'b0;
    time_set_in = 1'b0;
    time_load_in = '0;
    report_in = 1'b0;
    class_in = CLASS_NORMAL;
    energy_in = '0;
    flags_in = '0;
    take_in = '0;
    live_in = '0;
    enable_in = 1'b0;
    ready_in = 1'b0;
    sent_in = 1'b0;
    commit_settings();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      tick_in   = $urandom_range(7) == 0;
      report_in = $urandom_range(3) != 0;
      unique case ($urandom_range(
          9
      ))
        0: class_in = CLASS_ULTRAWIDE;
        1: class_in = CLASS_SATURATED;
        2: class_in = CLASS_RESERVED;
        default: class_in = CLASS_NORMAL;
      endcase
      energy_in = $urandom_range(3) == 0 ? 16'($urandom) : 16'($urandom_range(1200));
      flags_in  = 6'($urandom);
      for (int slot = 0; slot < Slots; slot++) begin
        take_in[slot] = $urandom_range(999) == 0;
        live_in[slot] = live_in[slot] + 32'($urandom_range(1));
      end
      time_set_in  = $urandom_range(49999) == 0;
      time_load_in = {16'($urandom), 32'($urandom)};
      if ($urandom_range(2999) == 0) commit_settings();
      if (enable_in ? $urandom_range(19999) == 0 : $urandom_range(299) == 0) begin
        enable_in = !enable_in;
      end
      if ($urandom_range(4999) == 0)
        ready_percent = $urandom_range(3) == 0 ? 2 : $urandom_range(100, 30);
      ready_in = $urandom_range(99) < ready_percent;
      sent_in  = $urandom_range(1) == 0;
      if ($urandom_range(199_999) == 0) begin
        // Reset in mid-traffic abandons every integration and readout
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    $display("counted %0d at a swap %0d bins checked %0d packets %0d extended %0d settings %0d",
             counted, at_swap, bins_checked, packets, extended, settings);
    $display("stops %0d enables during a readout %0d", stops, enabled_while_reading);
    if (counted < 1000 || at_swap == 0 || bins_checked < 1000 || packets < 100 || extended == 0
        || settings == 0 || stops == 0 || enabled_while_reading == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
