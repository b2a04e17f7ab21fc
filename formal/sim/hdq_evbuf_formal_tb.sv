// Random run of the event buffer proof harness, so that its properties also run in simulation
module hdq_evbuf_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 40_000;
  localparam int unsigned Entries = 16;
  localparam int unsigned Channels = 4;

  logic                     clk;
  // The harness assertions take the reset as their disable condition
  /* verilator lint_off SYNCASYNCNET */
  logic                     rst_n;
  /* verilator lint_on SYNCASYNCNET */
  logic                     enq_valid;
  logic                     enq_waiting;
  logic [CHANNEL_WIDTH-1:0] enq_channel;
  logic                     deq_valid;
  logic [CHANNEL_WIDTH-1:0] deq_channel;
  logic                     flush;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_evbuf_formal #(
      .ENTRIES (Entries),
      .CHANNELS(Channels)
  ) u_harness (
      .clk        (clk),
      .rst_n      (rst_n),
      .enq_valid  (enq_valid),
      .enq_channel(enq_channel),
      .deq_valid  (deq_valid),
      .deq_channel(deq_channel),
      .flush      (flush)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned responses;
  int unsigned full_cycles;
  int unsigned flushes;
  int unsigned responses_after_flush;
  int unsigned back_to_back;
  logic [1:0] rsp_before;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      responses             <= 0;
      full_cycles           <= 0;
      flushes               <= 0;
      responses_after_flush <= 0;
      back_to_back          <= 0;
      rsp_before            <= '0;
      enq_waiting           <= 1'b0;
    end else begin
      rsp_before  <= {rsp_before[0], u_harness.deq_rsp.valid};
      enq_waiting <= enq_valid && !u_harness.enq_ready;
      if (u_harness.deq_rsp.valid) begin
        responses <= responses + 1;
        if (flushes != 0) responses_after_flush <= responses_after_flush + 1;
        if (rsp_before[1]) back_to_back <= back_to_back + 1;
      end
      if (u_harness.ready && u_harness.free_count == '0) full_cycles <= full_cycles + 1;
      if (flush) flushes <= flushes + 1;
    end
  end

  // Stimulus: phases that lean to filling or to draining, dequeues from non-empty lists
  // only, and a rare flush
  int unsigned phase_left;
  int unsigned fill_weight;
  logic [Channels-1:0] nonempty;

  always_comb begin
    for (int unsigned channel = 0; channel < Channels; channel++) begin
      nonempty[channel] = u_harness.list_count[channel] != '0;
    end
  end

  initial begin
    rst_n = 1'b0;
    enq_valid = 1'b0;
    enq_channel = '0;
    deq_valid = 1'b0;
    deq_channel = '0;
    flush = 1'b0;
    phase_left = 0;
    fill_weight = 2;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (phase_left == 0) begin
        phase_left  = $urandom_range(20, 300);
        fill_weight = $urandom_range(0, 4);
      end else begin
        phase_left--;
      end

      // An offered event stays offered until the buffer takes it
      if (!enq_waiting || flush) begin
        enq_valid   = $urandom_range(0, 3) < fill_weight;
        enq_channel = CHANNEL_WIDTH'($urandom_range(0, Channels - 1));
      end

      deq_valid   = 1'b0;
      deq_channel = CHANNEL_WIDTH'($urandom_range(0, Channels - 1));
      if (nonempty != '0 && $urandom_range(0, 3) >= fill_weight) begin
        while (!nonempty[deq_channel[$clog2(
            Channels
        )-1:0]]) begin
          deq_channel = CHANNEL_WIDTH'($urandom_range(0, Channels - 1));
        end
        deq_valid = 1'b1;
      end

      flush = $urandom_range(0, 4000) == 0;
    end

    $display("responses %0d (%0d after a flush, %0d back to back), full cycles %0d, flushes %0d",
             responses, responses_after_flush, back_to_back, full_cycles, flushes);
    if (responses < 1000 || responses_after_flush == 0 || back_to_back == 0 || full_cycles == 0 ||
        flushes == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
