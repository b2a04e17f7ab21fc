// Random run of the pairing proof harness, so that its properties and the stage's own
// assertions also run in simulation, with the full window range and the report point's gap
module hdq_pair_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 1_000_000;

  logic            clk;
  logic            rst_n;
  logic [3:0]      open_in;
  logic [3:0]      report_in;
  logic [3:0]      forced_in;
  logic [3:0]      saturated_in;
  logic            cpd_open_in;
  logic [1:0]      pair_enable;
  logic [1:0][1:0] pair_high;
  logic [1:0][1:0] pair_low;
  logic [3:0]      pair_window;
  logic            veto_discard;
  logic [1:0]      veto_window;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_pair_formal #(
      .WINDOW_MAX(PAIR_WINDOW_MAX),
      .REPORT_GAP(PAIR_WINDOW_MAX + 1)
  ) u_harness (
      .clk         (clk),
      .rst_n       (rst_n),
      .open_in     (open_in),
      .report_in   (report_in),
      .forced_in   (forced_in),
      .saturated_in(saturated_in),
      .cpd_open_in (cpd_open_in),
      .pair_enable (pair_enable),
      .pair_high   (pair_high),
      .pair_low    (pair_low),
      .pair_window (pair_window),
      .veto_discard(veto_discard),
      .veto_window (veto_window)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned kept = 0;
  int unsigned absorbed = 0;
  int unsigned ties = 0;
  int unsigned low_kept = 0;
  int unsigned forced = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      kept     <= kept + $countones(u_harness.enter_kept);
      absorbed <= absorbed + $countones(u_harness.enter_absorbed);
      ties     <= ties + $countones(u_harness.tie);
      low_kept <= low_kept + $countones(u_harness.low_kept);
      forced   <= forced + $countones(u_harness.reporting & forced_in);
    end
  end

  // A legal pair set: four distinct proof channels, two pairs
  task automatic draw_pairs();
    int order[4] = '{0, 1, 2, 3};
    order.shuffle();
    pair_enable  = 2'($urandom);
    pair_high[0] = 2'(order[0]);
    pair_low[0]  = 2'(order[1]);
    pair_high[1] = 2'(order[2]);
    pair_low[1]  = 2'(order[3]);
    pair_window  = 4'($urandom_range(PAIR_WINDOW_MAX));
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    open_in = '0;
    report_in = '0;
    forced_in = '0;
    saturated_in = '0;
    cpd_open_in = 1'b0;
    veto_discard = 1'($urandom);
    veto_window = 2'($urandom);
    draw_pairs();
    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      for (int index = 0; index < 4; index++) begin
        open_in[index] = $urandom_range(15) == 0;
        report_in[index] = $urandom_range(7) == 0;
        forced_in[index] = $urandom_range(199) == 0;
        saturated_in[index] = $urandom_range(9) == 0 ? !saturated_in[index] : saturated_in[index];
      end
      cpd_open_in = $urandom_range(63) == 0;
      if ($urandom_range(499) == 0) draw_pairs();
      if ($urandom_range(19999) == 0) begin
        // Reset in mid-traffic clears every match
        rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
    end

    $display("kept %0d absorbed %0d ties %0d low gain kept %0d forced %0d", kept, absorbed, ties,
             low_kept, forced);
    if (kept < 100 || absorbed < 100 || ties == 0 || low_kept == 0 || forced == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
