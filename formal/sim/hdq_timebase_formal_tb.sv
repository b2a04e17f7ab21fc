// Random run of the time base proof harness, so that its properties also run in simulation
module hdq_timebase_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 40_000;

  logic                                clk;
  logic                                rst_n;
  logic               [SLOT_WIDTH-1:0] phase_start;
  logic                                cut;
  logic                                frame_locked;
  logic                                pps_async;
  logic                                utc_valid;
  logic               [          31:0] utc_word;
  hdq_burst_trigger_t                  burst_trigger;
  logic                                burst_enable;
  logic                                time_set;
  logic               [TIME_WIDTH-1:0] time_load;
  int                                  load_hold = 0;
  logic                                time_ready;
  logic                                watch;
  logic                                ready_coin;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_timebase_formal #(
      .CHECK_ORDER(1'b1),
      .UTC_SPACING(1)
  ) u_harness (
      .clk          (clk),
      .rst_n        (rst_n),
      .phase_start  (phase_start),
      .cut          (cut),
      .frame_locked (frame_locked),
      .pps_async    (pps_async),
      .utc_valid    (utc_valid),
      .utc_word     (utc_word),
      .burst_trigger(burst_trigger),
      .burst_enable (burst_enable),
      .time_set     (time_set),
      .time_load    (time_load),
      .time_ready   (time_ready),
      .watch        (watch)
  );

  assign time_ready = ready_coin && u_harness.time_word.valid;

  // Tallies that show the run reached the cases the properties are about
  int unsigned carries_out;
  int unsigned pps_out;
  int unsigned utc_out;
  int unsigned burst_out;
  int unsigned drops;
  int unsigned multiple_drops;
  int unsigned watched_out;
  logic        packet_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carries_out    <= 0;
      pps_out        <= 0;
      utc_out        <= 0;
      burst_out      <= 0;
      drops          <= 0;
      multiple_drops <= 0;
      watched_out    <= 0;
      packet_start   <= 1'b1;
    end else begin
      if (u_harness.time_word.valid && time_ready) begin
        if (packet_start) begin
          case (u_harness.time_word.data[28:26])
            3'(PACKET_CARRY): carries_out <= carries_out + 1;
            3'(PACKET_PPS): pps_out <= pps_out + 1;
            3'(PACKET_BURST): burst_out <= burst_out + 1;
            default: utc_out <= utc_out + 1;
          endcase
        end
        packet_start <= u_harness.time_word.last;
      end
      drops <= drops + u_harness.time_fifo_drops;
      if (u_harness.time_fifo_drops > 3'd1) multiple_drops <= multiple_drops + 1;
      if (u_harness.g_order.tracking && u_harness.g_order.ahead == '0
          && u_harness.time_word.valid && time_ready) begin
        watched_out <= watched_out + 1;
      end
    end
  end

  // Stimulus: loads just below a wrap, PPS pulses of three cycles or more,
  // UTC strobes alone or in runs of consecutive cycles, burst triggers with BURST_EN mostly
  // set, and reads that stall in long runs
  int unsigned pps_left;
  int unsigned utc_run;
  int unsigned stall_left;
  int unsigned lock_cycle;

  initial begin
    rst_n = 1'b0;
    phase_start = 2'($urandom);
    cut = 1'b0;
    frame_locked = 1'b0;
    pps_async = 1'b0;
    utc_valid = 1'b0;
    utc_word = '0;
    burst_trigger = '0;
    burst_enable = 1'b1;
    time_set = 1'b0;
    time_load = '0;
    watch = 1'b0;
    ready_coin = 1'b0;
    pps_left = 0;
    utc_run = 0;
    stall_left = 0;
    lock_cycle = $urandom_range(5, 12);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (cycle == int'(lock_cycle)) frame_locked = 1'b1;
      cut = $urandom_range(0, 30) == 0;

      if (pps_left != 0) begin
        pps_left--;
        pps_async = pps_left != 0;
      end else if ($urandom_range(0, 40) == 0) begin
        pps_left  = $urandom_range(3, 8);
        pps_async = 1'b1;
      end else begin
        pps_async = 1'b0;
      end

      utc_valid = 1'b0;
      if (utc_run != 0) begin
        utc_run--;
        utc_valid = 1'b1;
        utc_word  = $urandom;
      end else if ($urandom_range(0, 12) == 0) begin
        utc_valid = 1'b1;
        utc_word  = $urandom;
        if ($urandom_range(0, 15) == 0) utc_run = $urandom_range(1, 40);
      end

      burst_trigger = '0;
      if ($urandom_range(0, 30) == 0) begin
        burst_trigger = '{
            valid: 1'b1,
            number: 8'($urandom),
            level: 4'($urandom_range(0, 9)),
            range_index: 2'($urandom),
            instances: 4'($urandom)
        };
      end
      if ($urandom_range(0, 500) == 0) burst_enable = !burst_enable;

      // TIME_LOAD holds while a TIME_SET is armed, as the register file keeps it
      time_set = 1'b0;
      if (load_hold != 0) begin
        load_hold--;
      end else begin
        time_set  = $urandom_range(0, 60) == 0;
        time_load = {24'($urandom), 24'hFFFFFF - 24'($urandom_range(0, 6))};
        if (time_set) load_hold = 4;
      end

      if (stall_left != 0) begin
        stall_left--;
        ready_coin = 1'b0;
      end else if ($urandom_range(0, 400) == 0) begin
        stall_left = $urandom_range(40, 200);
        ready_coin = 1'b0;
      end else begin
        ready_coin = $urandom_range(0, 3) != 0;
      end

      watch = $urandom_range(0, 3) == 0;
    end

    $display(
        "carries %0d, PPS %0d, UTC %0d, burst %0d, drops %0d (%0d cycles with several), watched carries %0d",
        carries_out, pps_out, utc_out, burst_out, drops, multiple_drops, watched_out);
    if (carries_out == 0 || pps_out == 0 || utc_out == 0 || burst_out == 0 || drops == 0
        || multiple_drops == 0 || watched_out == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
