// Shaper unit testbench: replays gen.py's lane stream and logs every output cycle for check.py
module tb;
  import hdq_pkg::*;

  localparam int unsigned Lane = 2;
  localparam int unsigned Latency = 9;
  localparam int unsigned ShapeFields = 6;

  logic                           clk = 1'b0;
  logic                           rst_n = 1'b1;
  hdq_cfg_t                       cfg;
  logic           [NUM_SLOTS-1:0] ch_restart;
  hdq_bl_sample_t                 bl_sample;
  hdq_shaped_t                    shaped;

  // The first edge of rst_n comes before the first clock edge, so the
  // asynchronous resets act from the start also in four-state runs
  initial begin
    #1 rst_n = 1'b0;
    forever #1 clk = ~clk;
  end

  hdq_shaper #(
      .LANE(Lane)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .ch_restart(ch_restart),
      .bl_sample (bl_sample),
      .shaped    (shaped)
  );

  // What was driven, for the pass-through checks
  int driven_reset[$];
  hdq_bl_sample_t driven_sample[$];

  int errors = 0;
  int checks = 0;

  // One channel's six shape settings from a file, false when some are missing
  function automatic bit read_shape(int file, int channel);
    int value[ShapeFields];
    if ($fscanf(
            file,
            "%d %d %d %d %d %d",
            value[0],
            value[1],
            value[2],
            value[3],
            value[4],
            value[5]
        ) != ShapeFields) begin
      return 1'b0;
    end
    cfg.ch[channel].rise = RISE_WIDTH'(value[0]);
    cfg.ch[channel].flat = FLAT_WIDTH'(value[1]);
    cfg.ch[channel].pz_m = PZ_M_WIDTH'(value[2]);
    cfg.ch[channel].pz_shift = PZ_SHIFT_WIDTH'(value[3]);
    cfg.ch[channel].fast_shift = 2'(value[4]);
    cfg.ch[channel].mode = trigger_mode_e'(value[5]);
    return 1'b1;
  endfunction

  // Valid, slot, index and saturated come out Latency cycles after they went
  // in, unless a reset fell in between
  task automatic check_outputs(int cycle);
    hdq_bl_sample_t source;
    bit expect_valid;
    if (cycle < Latency) begin
      expect_valid = 1'b0;
    end else begin
      source = driven_sample[cycle-Latency];
      expect_valid = source.valid;
      for (int c = cycle - Latency; c < cycle; c++) begin
        if (driven_reset[c] != 0) expect_valid = 1'b0;
      end
    end
    checks++;
    if (shaped.valid !== expect_valid) begin
      errors++;
      $error("cycle %0d: valid %b, expected %b", cycle, shaped.valid, expect_valid);
    end else if (expect_valid) begin
      if (shaped.slot !== source.slot || shaped.index !== source.index ||
          shaped.saturated !== source.saturated || shaped.acq !== source.acq) begin
        errors++;
        $error("cycle %0d: slot %0d index %0d saturated %b acq %b, expected %0d %0d %b %b", cycle,
               shaped.slot, shaped.index, shaped.saturated, shaped.acq, source.slot, source.index,
               source.saturated, source.acq);
      end
      if ($isunknown(
              {
                shaped.fast,
                shaped.fast_sum,
                shaped.fast_shift,
                shaped.trap,
                shaped.settled,
                shaped.restart
              }
          )) begin
        errors++;
        $error("cycle %0d: unknown bits in a valid output", cycle);
      end
    end
  endtask

  initial begin
    string dir;
    int config_file;
    int stimulus_file;
    int log_file;
    int cycles;
    int fields[9];

    if (!$value$plusargs("dir=%s", dir)) dir = ".";
    config_file = $fopen({dir, "/config.txt"}, "r");
    stimulus_file = $fopen({dir, "/stimulus.txt"}, "r");
    log_file = $fopen({dir, "/shaped.txt"}, "w");
    if (config_file == 0 || stimulus_file == 0 || log_file == 0) begin
      $fatal(1, "cannot open the stimulus or the log in %s", dir);
    end

    cfg = '{ch: '{default: CH_CFG_RESET}, sys: SYS_CFG_RESET};
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!read_shape(config_file, channel)) begin
        $fatal(1, "config.txt: line %0d unreadable", channel + 1);
      end
    end
    if ($fscanf(stimulus_file, "%d", cycles) != 1) $fatal(1, "stimulus.txt: no cycle count");

    bl_sample  = '0;
    ch_restart = '0;

    // Replay, then drain the pipeline with idle cycles
    for (int cycle = 0; cycle < cycles + Latency + 2; cycle++) begin
      @(negedge clk);
      // Signed fields go through casts, which one simulator needs to print them right
      $fwrite(log_file, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d\n", cycle, shaped.valid,
              shaped.slot, shaped.index, int'(shaped.fast), int'(shaped.fast_sum),
              longint'(shaped.trap), shaped.saturated, shaped.settled, shaped.fast_shift,
              shaped.restart);
      check_outputs(cycle);

      if (cycle < cycles) begin
        if ($fscanf(
                stimulus_file,
                "%d %d %d %d %d %d %d %d %d",
                fields[0],
                fields[1],
                fields[2],
                fields[3],
                fields[4],
                fields[5],
                fields[6],
                fields[7],
                fields[8]
            ) != 9) begin
          $fatal(1, "stimulus.txt: cycle %0d unreadable", cycle);
        end
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          if (fields[8][slot]) begin
            if (!read_shape(stimulus_file, Lane * NUM_SLOTS + slot)) begin
              $fatal(1, "stimulus.txt: settings of cycle %0d unreadable", cycle);
            end
          end
        end
        rst_n = !fields[0];
        bl_sample = '{
            valid: fields[1] != 0,
            slot: SLOT_WIDTH'(fields[2]),
            index: INDEX_WIDTH'(fields[3]),
            x: SAMPLE_WIDTH'(fields[4]),
            y: SAMPLE_WIDTH'(fields[5]),
            saturated: fields[6] != 0,
            settled: fields[7] != 0,
            acq: 1'($urandom)
        };
        ch_restart = NUM_SLOTS'(fields[8]);
      end else begin
        rst_n = 1'b1;
        bl_sample = '0;
        ch_restart = '0;
      end
      driven_reset.push_back(rst_n ? 0 : 1);
      driven_sample.push_back(bl_sample);
    end

    $fclose(log_file);
    $fclose(stimulus_file);
    $fclose(config_file);
    if (checks < cycles) begin
      $fatal(1, "only %0d of %0d cycles checked", checks, cycles);
    end
    if (errors != 0) begin
      $fatal(1, "%0d errors", errors);
    end
    $display("%0d output cycles checked for pass-through fields, log in %s/shaped.txt", checks,
             dir);
    $display("TEST PASSED");
    $finish;
  end

endmodule
