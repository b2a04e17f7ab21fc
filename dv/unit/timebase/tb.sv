// Time base unit test: counter, carry, PPS and UTC time tags, FIFO overflow
module tb;
  import hdq_pkg::*;

  localparam int unsigned PortLatency = 2;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  logic                  frame_locked;
  logic [SLOT_WIDTH-1:0] frame_phase;
  logic                  pps_async;
  logic                  utc_valid;
  logic [31:0]           utc_word;
  hdq_command_t          command;
  hdq_time_t             time_code;
  logic [TIME_WIDTH-1:0] time_now;
  logic [31:0]           pps_period;
  hdq_word_t             time_word;
  logic                  time_ready;
  logic                  time_fifo_drop;

  hdq_timebase #(
      .PORT_LATENCY(PortLatency)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .frame_locked  (frame_locked),
      .frame_phase   (frame_phase),
      .pps_async     (pps_async),
      .utc_valid     (utc_valid),
      .utc_word      (utc_word),
      .time_set      (command.time_set),
      .time_load     (command.time_load),
      .time_code     (time_code),
      .time_now      (time_now),
      .pps_period    (pps_period),
      .time_word     (time_word),
      .time_ready    (time_ready),
      .time_fifo_drop(time_fifo_drop)
  );

  // Reference time at the lane input stage's output
  longint unsigned cycle = 0;
  longint unsigned ref_index = 0;
  logic            ref_started = 1'b0;
  longint unsigned ref_index_at[longint unsigned];
  int unsigned     ref_phase_at[longint unsigned];
  int              errors = 0;

  typedef struct {
    int unsigned     kind;
    longint unsigned index;
    int unsigned     phase;
    logic            load;
    logic [31:0]     extra;
  } expected_t;

  expected_t   expected[$];
  int unsigned drops_seen = 0;
  int unsigned drops_expected = 0;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (time_fifo_drop) drops_seen++;
  end

  // Phase generator and reference counter
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase <= '0;
    end else begin
      frame_phase <= frame_phase + 1'b1;
    end
  end

  always @(negedge clk) begin
    if (rst_n && frame_locked) begin
      ref_index_at[cycle] = ref_index;
      ref_phase_at[cycle] = frame_phase;
      if (time_code.locked) begin
        if (time_code.sample_count != ref_index) begin
          $error("cycle %0d: sample_count %0d, expected %0d", cycle, time_code.sample_count,
                 ref_index);
          errors++;
        end
      end
    end
  end

  logic            ref_load = 1'b0;
  longint unsigned ref_load_value;

  always @(posedge clk) begin
    if (rst_n && frame_locked && frame_phase == 2'd3) begin
      if (ref_load) begin
        ref_index <= ref_load_value;
        ref_load  <= 1'b0;
      end else if (!ref_started) begin
        ref_started <= 1'b1;
        ref_index   <= 0;
      end else begin
        ref_index <= ref_index + 1;
      end
    end
  end

  // Collector
  logic [31:0] words[$];
  int unsigned ready_percent = 100;

  always @(posedge clk) begin
    if (rst_n && time_word.valid && time_ready) begin
      words.push_back(time_word.data);
      if (time_word.last) check_packet();
    end
  end

  always @(negedge clk) begin
    time_ready = time_word.valid && ($urandom_range(99) < ready_percent);
  end

  task automatic check_packet();
    expected_t   exp;
    int unsigned kind;
    kind = words[0][28:26];
    if (expected.size() == 0) begin
      $error("unexpected packet type %0d", kind);
      errors++;
      words.delete();
      return;
    end
    exp = expected.pop_front();
    if (kind != exp.kind) begin
      $error("packet type %0d, expected %0d", kind, exp.kind);
      errors++;
    end else if (kind == 0) begin
      if (words.size() != 1 || words[0][23:0] != exp.index[47:24] || words[0][25] != exp.load) begin
        $error("carry %h, expected STime %h load %0d", words[0], exp.index[47:24], exp.load);
        errors++;
      end
    end else begin
      if (words.size() != 3 || words[0][23:0] != exp.index[47:24]
          || words[1] != {4'd0, exp.index[23:0], 4'(exp.phase * 4)} || words[2] != exp.extra) begin
        $error("type %0d words %h %h %h, expected index %h phase %0d extra %h", kind,
               words[0], words[1], words.size() > 2 ? words[2] : 0, exp.index, exp.phase,
               exp.extra);
        errors++;
      end
    end
    words.delete();
  endtask

  // PPS edge sampled at the next rising edge, which is its port cycle
  longint unsigned last_pps_cycle = 0;
  logic            pps_seen = 1'b0;

  task automatic pps_pulse();
    expected_t exp;
    @(negedge clk);
    pps_async = 1'b1;
    @(negedge clk);
    exp.kind  = 1;
    exp.load  = 1'b0;
    exp.extra = pps_seen ? 32'(cycle - last_pps_cycle) : 32'd0;
    last_pps_cycle = cycle;
    pps_seen = 1'b1;
    fork
      begin
        longint unsigned port_cycle;
        port_cycle = cycle;
        repeat (PortLatency + 1) @(negedge clk);
        exp.index = ref_index_at[port_cycle+PortLatency];
        exp.phase = ref_phase_at[port_cycle+PortLatency];
        expected.push_back(exp);
      end
    join_none
    repeat (3) @(negedge clk);
    pps_async = 1'b0;
    repeat (3) @(negedge clk);
  endtask

  task automatic utc_strobe(input logic [31:0] word);
    expected_t exp;
    @(negedge clk);
    utc_valid = 1'b1;
    utc_word  = word;
    @(negedge clk);
    exp.kind  = 2;
    exp.load  = 1'b0;
    exp.extra = word;
    fork
      begin
        longint unsigned port_cycle;
        port_cycle = cycle;
        repeat (PortLatency + 1) @(negedge clk);
        exp.index = ref_index_at[port_cycle+PortLatency];
        exp.phase = ref_phase_at[port_cycle+PortLatency];
        expected.push_back(exp);
      end
    join_none
    utc_valid = 1'b0;
  endtask

  task automatic time_set(input longint unsigned value);
    expected_t exp;
    @(negedge clk);
    command.time_set  = 1'b1;
    command.time_load = value[47:0];
    @(negedge clk);
    command.time_set = 1'b0;
    // The load lands at the next period boundary
    ref_load_value = value;
    ref_load = 1'b1;
    exp.kind  = 0;
    exp.load  = 1'b1;
    exp.index = value;
    exp.phase = 0;
    exp.extra = 0;
    expected.push_back(exp);
  endtask

  // Carry expectations follow the reference counter
  always @(posedge clk) begin
    expected_t exp;
    if (rst_n && frame_locked && frame_phase == 2'd3 && ref_started
        && ref_index[23:0] == 24'hFFFFFF && !command.time_set) begin
      exp.kind  = 0;
      exp.load  = 1'b0;
      exp.index = ref_index + 1;
      exp.phase = 0;
      exp.extra = 0;
      expected.push_back(exp);
    end
  end

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frame_locked = 1'b0;
    pps_async    = 1'b0;
    utc_valid    = 1'b0;
    utc_word     = '0;
    command      = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (7) @(negedge clk);
    frame_locked = 1'b1;
    repeat (40) @(negedge clk);

    // PPS at each of the four phases, UTC strobes
    for (int phase = 0; phase < 4; phase++) begin
      while (frame_phase != 2'(phase)) @(negedge clk);
      pps_pulse();
      repeat ($urandom_range(3, 20)) @(negedge clk);
      utc_strobe($urandom());
    end

    // Wrap from a load, with a PPS edge in the wrapping sample
    repeat (20) @(negedge clk);
    wait (expected.size() == 0);
    for (int phase = 0; phase < 4; phase++) begin
      time_set(48'h0000_05FF_FFF8 + 48'(phase) * 48'h0100_0000);
      while (!(ref_index[23:0] == 24'hFFFFFF && frame_phase == 2'(phase))) @(negedge clk);
      pps_pulse();
      repeat (100) @(negedge clk);
      wait (expected.size() == 0);
    end

    // FIFO overflow with the sink stalled
    ready_percent = 0;
    for (int packet = 0; packet < 40; packet++) begin
      utc_strobe(32'(packet));
      repeat (2) @(negedge clk);
    end
    // 32 in the FIFO, the rest are dropped
    repeat (10) @(negedge clk);
    drops_expected = 40 - TIME_FIFO_DEPTH;
    repeat (drops_expected) void'(expected.pop_back());
    ready_percent = 60;
    repeat (400) @(negedge clk);

    if (expected.size() != 0) begin
      $error("%0d expected packets missing", expected.size());
      errors++;
    end
    if (drops_seen != drops_expected) begin
      $error("drops %0d, expected %0d", drops_seen, drops_expected);
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "watchdog");
  end
endmodule
