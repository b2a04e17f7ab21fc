// Baseline unit test: replays gen.py's samples and gates and compares every output. Each
// channel has its own sample count, so that loads can be placed against its block size.
module tb;
  import hdq_pkg::*;

  localparam int Lane = 1;
  localparam int OutputLatency = 2;
  localparam int MaxSamples = 20000;
  localparam int MaxCycles = MaxSamples * NUM_SLOTS;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  hdq_cfg_t                                         cfg;
  logic           [NUM_SLOTS-1:0]                   ch_restart;
  hdq_time_t                                        time_code;
  hdq_sample_t                                      sample;
  hdq_gate_t                                        gate;
  hdq_bl_sample_t                                   bl_sample;
  logic           [NUM_SLOTS-1:0][SAMPLE_WIDTH-1:0] baseline;

  hdq_baseline #(
      .LANE(Lane)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ch_restart(ch_restart),
      .time_code (time_code),
      .sample    (sample),
      .gate      (gate),
      .bl_sample (bl_sample),
      .baseline  (baseline)
  );

  // Stimulus, one row per cycle in slot order, and the expected output of each row
  typedef struct {
    logic valid;
    int   x;
    logic saturated;
    logic gate;
    logic holdoff;
    logic reacquire;
    logic gate_sent;
    int   restart_delay;
    int   shift;
    int   slew;
    int   count;
  } row_t;

  typedef struct {
    int   y;
    logic settled;
    int   level;
  } expected_t;

  row_t      rows         [MaxCycles];
  expected_t expected     [MaxCycles];
  int        gate_latency;
  int        samples;
  int        total;
  int        errors = 0;
  int        checked = 0;

  task automatic read_files(string dir);
    int file;
    int count;
    int gates_for_invalid;
    file = $fopen({dir, "/stimulus.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/stimulus.txt", dir);
    count = $fscanf(file, "%d %d %d", gate_latency, samples, gates_for_invalid);
    if (count != 3 || samples > MaxSamples) $fatal(1, "bad stimulus header");
    total = samples * NUM_SLOTS;
    cfg   = '{ch: '{default: CH_CFG_RESET}, sys: SYS_CFG_RESET};
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      int shift;
      int slew;
      count = $fscanf(file, "%d %d", shift, slew);
      if (count != 2) $fatal(1, "bad settings line");
      cfg.ch[Lane*NUM_SLOTS+slot].baseline_shift = 3'(shift);
      cfg.ch[Lane*NUM_SLOTS+slot].baseline_slew  = 16'(slew);
    end
    for (int row = 0; row < total; row++) begin
      int valid, saturated, gated, holdoff, reacquire, sent;
      count = $fscanf(
          file,
          "%d %d %d %d %d %d %d %d %d %d %d",
          valid,
          rows[row].x,
          saturated,
          gated,
          holdoff,
          reacquire,
          sent,
          rows[row].restart_delay,
          rows[row].shift,
          rows[row].slew,
          rows[row].count
      );
      if (count != 11) $fatal(1, "bad stimulus row %0d", row);
      rows[row].valid = 1'(valid);
      rows[row].saturated = 1'(saturated);
      rows[row].gate = 1'(gated);
      rows[row].holdoff = 1'(holdoff);
      rows[row].reacquire = 1'(reacquire);
      rows[row].gate_sent = 1'(sent);
    end
    $fclose(file);

    file = $fopen({dir, "/expected.txt"}, "r");
    if (file == 0) $fatal(1, "cannot open %s/expected.txt", dir);
    for (int row = 0; row < total; row++) begin
      int settled;
      count = $fscanf(file, "%d %d %d", expected[row].y, settled, expected[row].level);
      if (count != 3) $fatal(1, "bad expected row %0d", row);
      expected[row].settled = 1'(settled);
    end
    $fclose(file);
  endtask

  // Every rising edge checks the outputs of the cycle it ends and drives the next one.
  // Row r enters in cycle r, leaves OutputLatency cycles later, and its gate comes back
  // gate_latency cycles after that.
  int cycle = -1;

  // ACQ_EN only passes through, so any pattern that changes between sample periods will do
  function automatic logic acq_of(int row);
    return 1'(row / NUM_SLOTS / 5 % 2);
  endfunction

  task automatic check_output(int row);
    int slot;
    int index;
    slot  = row % NUM_SLOTS;
    index = row / NUM_SLOTS;
    checked++;
    if (bl_sample.valid !== rows[row].valid || bl_sample.slot !== SLOT_WIDTH'(slot) ||
        bl_sample.index !== INDEX_WIDTH'(rows[row].count) || int'(bl_sample.x) != rows[row].x ||
        bl_sample.saturated !== rows[row].saturated || bl_sample.acq !== acq_of(row)) begin
      errors++;
      $error("sample %0d slot %0d: passed through wrongly", index, slot);
    end
    if (int'(bl_sample.y) != expected[row].y || bl_sample.settled !== expected[row].settled ||
        int'($signed(
            baseline[slot]
        )) != expected[row].level) begin
      errors++;
      if (errors < 20) begin
        $error("sample %0d slot %0d: y %0d settled %0b baseline %0d, expected %0d %0b %0d", index,
               slot, bl_sample.y, bl_sample.settled, $signed(baseline[slot]), expected[row].y,
               expected[row].settled, expected[row].level);
      end
    end
  endtask

  // Cover points, counted by the checker bound into the unit
  task automatic check_cover();
    int unsigned counts[string];
    for (int shift = 3; shift <= 6; shift++) begin
      counts[$sformatf("window filled with B %0d", shift)] = dut.u_cover_baseline.filled[shift];
    end
    counts["restart straddling a block"] = dut.u_cover_baseline.straddled;
    counts["slew-limited step"] = dut.u_cover_baseline.slewed;
    counts["refill after reacquisition"] = dut.u_cover_baseline.refilled;
    foreach (counts[name]) begin
      $display("cover %s: %0d", name, counts[name]);
      if (counts[name] == 0) begin
        errors++;
        $error("cover point not reached: %s", name);
      end
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      int next;
      int gate_row;
      if (cycle - OutputLatency >= 0 && cycle - OutputLatency < total) begin
        check_output(cycle - OutputLatency);
      end
      cycle++;
      next = cycle;

      // Sample and time code
      if (next < total) begin
        sample <= '{
            valid: rows[next].valid,
            slot: SLOT_WIDTH'(next % NUM_SLOTS),
            index: INDEX_WIDTH'(rows[next].count),
            x: SAMPLE_WIDTH'(rows[next].x),
            saturated: rows[next].saturated,
            acq: acq_of(next)
        };
        time_code <= '{
            locked: 1'b1,
            phase: SLOT_WIDTH'(next % NUM_SLOTS),
            sample_start: next % NUM_SLOTS == 0,
            sample_count: TIME_WIDTH'(rows[next].count)
        };
      end else begin
        sample <= '0;
      end

      // Restarts come a few cycles ahead of their first sample, with the new settings
      ch_restart <= '0;
      for (int ahead = 0; ahead < NUM_SLOTS; ahead++) begin
        int row;
        row = next + ahead;
        if (row < total && rows[row].restart_delay == ahead) begin
          ch_restart[row%NUM_SLOTS] <= 1'b1;
          cfg.ch[Lane*NUM_SLOTS+row%NUM_SLOTS].baseline_shift <= 3'(rows[row].shift);
          cfg.ch[Lane*NUM_SLOTS+row%NUM_SLOTS].baseline_slew <= 16'(rows[row].slew);
        end
      end

      // Gate of the row that left gate_latency cycles ago
      gate_row = next - OutputLatency - gate_latency;
      if (gate_row >= 0 && gate_row < total && rows[gate_row].gate_sent) begin
        gate <= '{
            valid: 1'b1,
            slot: SLOT_WIDTH'(gate_row % NUM_SLOTS),
            index: INDEX_WIDTH'(rows[gate_row].count),
            gate: rows[gate_row].gate,
            holdoff: rows[gate_row].holdoff,
            reacquire: rows[gate_row].reacquire
        };
      end else begin
        gate <= '0;
      end
    end
  end

  initial begin
    string dir;
    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    read_files(dir);
    sample = '0;
    gate = '0;
    ch_restart = '0;
    time_code = '0;
    $display("gate latency %0d cycles, %0d samples a channel", gate_latency, samples);
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    wait (cycle >= total + OutputLatency + 1);
    @(negedge clk);
    if (checked != total) begin
      errors++;
      $error("checked %0d of %0d outputs", checked, total);
    end
    check_cover();
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

endmodule
