// Random run of the classifier proof harness, so that its properties also run in simulation
module hdq_trigger_formal_tb;
  import hdq_pkg::*;

  localparam int unsigned Cycles = 200_000;

  logic                  clk;
  logic                  rst_n;
  logic [SLOT_WIDTH-1:0] slot_start;
  logic                  sample_valid;
  logic [           1:0] level;
  logic                  saturated;
  logic                  settled;
  logic                  acq_enable;
  logic [ NUM_SLOTS-1:0] ch_restart;
  logic [ NUM_SLOTS-1:0] force_apply;
  logic [           1:0] rise_qual;
  logic [           1:0] fall_qual;
  logic [           2:0] sat_holdoff;
  logic [           4:0] normal_deadtime;
  logic [           5:0] max_duration;
  logic [           1:0] peak_delay;
  logic [           1:0] veto_window;

  initial clk = 1'b0;
  always #1.111 clk = ~clk;

  // One harness of each kind, on the same stimulus except for forced apply
  logic [NUM_SLOTS-1:0] no_force;
  assign no_force = '0;

  hdq_trigger_formal #(
      .ALLOW_FORCE(1'b0)
  ) u_holdoff (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .sample_valid   (sample_valid),
      .level          (level),
      .saturated      (saturated),
      .settled        (settled),
      .acq_enable     (acq_enable),
      .ch_restart     (ch_restart),
      .force_apply    (no_force),
      .rise_qual      (rise_qual),
      .fall_qual      (fall_qual),
      .sat_holdoff    (sat_holdoff),
      .normal_deadtime(normal_deadtime),
      .max_duration   (max_duration),
      .peak_delay     (peak_delay),
      .veto_window    (veto_window)
  );

  hdq_trigger_formal #(
      .ALLOW_FORCE(1'b1)
  ) u_forced (
      .clk            (clk),
      .rst_n          (rst_n),
      .slot_start     (slot_start),
      .sample_valid   (sample_valid),
      .level          (level),
      .saturated      (saturated),
      .settled        (settled),
      .acq_enable     (acq_enable),
      .ch_restart     (ch_restart),
      .force_apply    (force_apply),
      .rise_qual      (rise_qual),
      .fall_qual      (fall_qual),
      .sat_holdoff    (sat_holdoff),
      .normal_deadtime(normal_deadtime),
      .max_duration   (max_duration),
      .peak_delay     (peak_delay),
      .veto_window    (veto_window)
  );

  // Tallies that show the run reached the cases the properties are about
  int unsigned saturated_reports;
  int unsigned other_reports;
  int unsigned holdoff_samples;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturated_reports <= 0;
      other_reports     <= 0;
      holdoff_samples   <= 0;
    end else begin
      if (u_holdoff.report.valid) begin
        if (u_holdoff.report.event_data.event_class == CLASS_SATURATED) begin
          saturated_reports <= saturated_reports + 1;
        end else begin
          other_reports <= other_reports + 1;
        end
      end
      if (u_holdoff.status.valid && u_holdoff.status_holdoff) begin
        holdoff_samples <= holdoff_samples + 1;
      end
    end
  end

  // Stimulus: each channel alternates quiet stretches and pulses with a level per
  // sample, so that runs above THR_HI and below THR_LO of every length occur
  logic [NUM_SLOTS-1:0][7:0] pulse_left;

  initial begin
    rst_n = 1'b0;
    slot_start = 2'($urandom);
    rise_qual = 2'($urandom_range(1, 3));
    fall_qual = 2'($urandom_range(1, 3));
    sat_holdoff = 3'($urandom_range(1, 7));
    normal_deadtime = 5'($urandom_range(1, 31));
    max_duration = 6'($urandom_range(1, 63));
    peak_delay = 2'($urandom_range(1, 3));
    veto_window = 2'($urandom);
    sample_valid = 1'b0;
    level = 2'd0;
    saturated = 1'b0;
    settled = 1'b1;
    acq_enable = 1'b1;
    ch_restart = '0;
    force_apply = '0;
    pulse_left = '0;
    $display("RISE_QUAL %0d FALL_QUAL %0d SAT_HOLDOFF %0d NORMAL_DEADTIME %0d MAX_DURATION %0d",
             rise_qual, fall_qual, sat_holdoff, normal_deadtime, max_duration);
    $display("PEAK_DELAY %0d VETO_WINDOW %0d", peak_delay, veto_window);

    repeat (3) @(posedge clk);
    rst_n = 1'b1;

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      begin
        automatic int unsigned slot = 32'(u_holdoff.slot);
        sample_valid = $urandom_range(0, 31) != 0;
        if (pulse_left[slot] == 0 && $urandom_range(0, 20) == 0) begin
          pulse_left[slot] = 8'($urandom_range(1, 24));
        end
        if (pulse_left[slot] != 0) begin
          pulse_left[slot]--;
          level = ($urandom_range(0, 7) == 0) ? 2'd1 : 2'd2;
          saturated = $urandom_range(0, 5) == 0;
        end else begin
          level = ($urandom_range(0, 7) == 0) ? 2'd3 : 2'd0;
          saturated = $urandom_range(0, 200) == 0;
        end
      end
      settled = $urandom_range(0, 63) != 0;
      acq_enable = $urandom_range(0, 255) != 0;
      ch_restart = ($urandom_range(0, 127) == 0) ? 4'(1 << $urandom_range(0, 3)) : '0;
      force_apply = ($urandom_range(0, 255) == 0) ? 4'(1 << $urandom_range(0, 3)) : '0;
    end

    $display("saturated reports %0d, other reports %0d, hold-off samples %0d", saturated_reports,
             other_reports, holdoff_samples);
    if (saturated_reports == 0 || other_reports == 0 || holdoff_samples == 0) begin
      $error("the run missed a case");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
