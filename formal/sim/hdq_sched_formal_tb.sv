// Random run of the round-robin proof harness, so that its properties also run in simulation
module hdq_sched_formal_tb;

  localparam int unsigned Cycles = 40_000;
  localparam int unsigned Channels = 16;

  logic                clk;
  logic                rst_n;
  logic [Channels-1:0] request;
  logic                grant;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_sched_formal #(
      .CHANNELS(Channels)
  ) u_harness (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .grant  (grant)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned grants;
  int unsigned longest_waits;
  logic [Channels-1:0] waited_longest;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants         <= 0;
      longest_waits  <= 0;
      waited_longest <= '0;
    end else begin
      if (grant && u_harness.pick_valid) grants <= grants + 1;
      if (u_harness.longest_wait != '0) longest_waits <= longest_waits + 1;
      waited_longest <= waited_longest | u_harness.longest_wait;
    end
  end

  // Stimulus: phases where most channels request and hold their requests, as a backlog does,
  // and phases of sparse, changing requests; grants in most cycles, with stalls
  int unsigned phase_left;
  int unsigned hold_weight;
  int unsigned grant_weight;

  initial begin
    rst_n = 1'b0;
    request = '0;
    grant = 1'b0;
    phase_left = 0;
    hold_weight = 0;
    grant_weight = 0;

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      if (phase_left == 0) begin
        phase_left   = $urandom_range(50, 500);
        hold_weight  = $urandom_range(0, 16);
        grant_weight = $urandom_range(1, 8);
      end else begin
        phase_left--;
      end

      for (int channel = 0; channel < Channels; channel++) begin
        if ($urandom_range(0, 15) >= hold_weight) begin
          request[channel] = $urandom_range(0, 15) < hold_weight + 2;
        end
      end
      grant = $urandom_range(0, 7) < grant_weight;
    end

    $display("grants %0d, longest waits %0d, channels that waited longest %h", grants,
             longest_waits, waited_longest);
    if (grants < 10_000 || waited_longest != '1) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
