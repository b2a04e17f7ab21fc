// Random run of the scheduler's proof harness, so that its properties also run in simulation
module hdq_sched_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 200_000;
  localparam int unsigned Channels = 16;

  logic                clk;
  logic                rst_n;
  logic [Channels-1:0] request;
  logic                grant;
  logic                settings_take;
  logic [        15:0] wave_budget;
  logic [        15:0] wave_burst;
  logic [        15:0] wave_words;
  logic                wave_waiting;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  hdq_sched_formal #(
      .CHANNELS(Channels)
  ) u_harness (
      .clk    (clk),
      .rst_n  (rst_n),
      .request(request),
      .grant        (grant),
      .settings_take(settings_take),
      .wave_budget  (wave_budget),
      .wave_burst   (wave_burst),
      .wave_words   (wave_words),
      .wave_waiting (wave_waiting)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned grants;
  int unsigned longest_waits;
  logic [Channels-1:0] waited_longest;
  int unsigned wave_takes;
  int unsigned wave_longest;
  int unsigned wave_on_gain;
  int unsigned wave_over_cap;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grants         <= 0;
      longest_waits  <= 0;
      waited_longest <= '0;
      wave_takes     <= 0;
      wave_longest   <= 0;
      wave_on_gain   <= 0;
      wave_over_cap  <= 0;
    end else begin
      if (u_harness.wave_take) wave_takes <= wave_takes + 1;
      if (u_harness.wave_longest) wave_longest <= wave_longest + 1;
      if (u_harness.wave_on_gain) wave_on_gain <= wave_on_gain + 1;
      if (u_harness.wave_over_cap) wave_over_cap <= wave_over_cap + 1;
      if (grant && u_harness.pick_valid) grants <= grants + 1;
      if (u_harness.longest_wait != '0) longest_waits <= longest_waits + 1;
      waited_longest <= waited_longest | u_harness.longest_wait;
    end
  end

  // Stimulus: phases where most channels request and hold their requests, as a backlog does,
  // and phases of sparse, changing requests; grants in most cycles, with stalls. The waveform
  // source waits with packets of random length, often the longest or the shortest, under a
  // budget and burst of the phase, and the burst is sometimes lowered with the counter full.
  int unsigned phase_left;
  int unsigned hold_weight;
  int unsigned grant_weight;

  initial begin
    rst_n = 1'b0;
    request = '0;
    grant = 1'b0;
    settings_take = 1'b0;
    wave_budget = 16'd4500;
    wave_burst = 16'd1024;
    wave_words = 16'd6;
    wave_waiting = 1'b0;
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
        case ($urandom_range(0, 3))
          0: wave_budget = 16'd4500;
          1: wave_budget = 16'd0;
          default: wave_budget = 16'($urandom_range(1, 4500));
        endcase
        wave_burst = $urandom_range(0, 1) ? 16'($urandom_range(0, 2000)) : 16'd517;
      end else begin
        phase_left--;
      end

      for (int channel = 0; channel < Channels; channel++) begin
        if ($urandom_range(0, 15) >= hold_weight) begin
          request[channel] = $urandom_range(0, 15) < hold_weight + 2;
        end
      end
      grant = $urandom_range(0, 7) < grant_weight;

      // A taken packet gives way to a new one, of its own length
      if (u_harness.wave_take || !wave_waiting) begin
        wave_waiting = $urandom_range(0, 3) == 0;
        case ($urandom_range(0, 3))
          0: wave_words = 16'(WAVE_PACKET_WORDS_MAX);
          1: wave_words = 16'(WAVE_HEAD_WORDS + 2);
          default: wave_words = 16'($urandom_range(WAVE_HEAD_WORDS + 2, WAVE_PACKET_WORDS_MAX));
        endcase
      end
      settings_take = $urandom_range(0, 99) < 5;
      if (settings_take && $urandom_range(0, 9) == 0) wave_burst = 16'($urandom_range(0, 600));
    end

    // The counter filled past 600 with no packet waiting, then the burst lowered to 517 just
    // before a packet arrives
    for (int round = 0; round < 4; round++) begin
      @(negedge clk);
      wave_waiting = 1'b0;
      wave_budget = 16'd4500;
      wave_burst = 16'd2000;
      settings_take = 1'b1;
      @(negedge clk);
      settings_take = 1'b0;
      repeat (700 + 100 * round) @(negedge clk);
      settings_take = 1'b1;
      wave_burst = 16'd517;
      @(negedge clk);
      settings_take = 1'b0;
      wave_words = 16'(WAVE_HEAD_WORDS + 2 + round);
      wave_waiting = 1'b1;
      @(negedge clk);
      wave_waiting = 1'b0;
    end
    repeat (4) @(negedge clk);

    $display("grants %0d, longest waits %0d, channels that waited longest %h", grants,
             longest_waits, waited_longest);
    $display("waveform packets %0d, longest %0d, on a fresh credit %0d, over a lowered cap %0d",
             wave_takes, wave_longest, wave_on_gain, wave_over_cap);
    if (grants < 10_000 || waited_longest != '1 || wave_takes < 100 || wave_longest == 0 ||
        wave_on_gain == 0 || wave_over_cap == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
