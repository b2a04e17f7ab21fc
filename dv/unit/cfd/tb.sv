// Unit testbench of the constant-fraction timing and the report time of one lane.
// The stimulus gives, per sample and slot, the moving sum G with its flags, the CFD
// settings in force and the trigger's marks. G goes in as the shaper hands it over,
// and the marks follow five cycles later as the trigger's output would.
module tb;
  import hdq_pkg::*;

  localparam int unsigned LANE = 2;
  localparam int unsigned TRIGGER_LAG = 5;
  localparam int unsigned DRAIN_CYCLES = 24;
  localparam int unsigned RESET_CYCLES = 5;
  localparam int unsigned FIELDS = 14;

  typedef struct packed {
    logic                          valid;
    logic [FAST_SUM_WIDTH-1:0]     fast_sum;
    logic                          saturated;
    logic                          restart;
    logic [FAST_SHIFT_WIDTH-1:0]   fast_shift;
    logic [CFD_DELAY_WIDTH-1:0]    delay;
    logic [CFD_FRACTION_WIDTH-1:0] fraction;
    logic [CFD_ARM_WIDTH-1:0]      arm;
    logic [CFD_WINDOW_WIDTH-1:0]   window;
    logic                          record_start;
    logic                          event_open;
    logic                          report;
    logic                          early;
    logic                          peak;
  } line_t;

  logic        clk;
  logic        rst_n;
  hdq_cfg_t    cfg;
  hdq_shaped_t shaped;
  hdq_trig_t   trig;
  hdq_cfd_t    cfd;
  hdq_report_t report;

  hdq_cfd #(
      .LANE(LANE)
  ) u_cfd (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .shaped(shaped),
      .trig  (trig),
      .cfd   (cfd)
  );

  hdq_pulse #(
      .LANE(LANE)
  ) u_pulse (
      .clk   (clk),
      .rst_n (rst_n),
      .cfg   (cfg),
      .trig  (trig),
      .cfd   (cfd),
      .report(report)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  string run_dir;
  int    stimulus;
  int    report_log;
  int    samples;
  int    start_time;
  int    errors;
  int    reports;

  function automatic line_t read_line(input int handle, input int cycle);
    int    values[FIELDS];
    int    count;
    line_t result;
    count = $fscanf(
        handle,
        "%d %d %d %d %d %d %d %d %d %d %d %d %d %d",
        values[0],
        values[1],
        values[2],
        values[3],
        values[4],
        values[5],
        values[6],
        values[7],
        values[8],
        values[9],
        values[10],
        values[11],
        values[12],
        values[13]
    );
    if (count != FIELDS) $fatal(1, "stimulus: short line at cycle %0d", cycle);
    result.valid        = values[0][0];
    result.fast_sum     = FAST_SUM_WIDTH'(values[1]);
    result.saturated    = values[2][0];
    result.restart      = values[3][0];
    result.fast_shift   = FAST_SHIFT_WIDTH'(values[4]);
    result.delay        = CFD_DELAY_WIDTH'(values[5]);
    result.fraction     = CFD_FRACTION_WIDTH'(values[6]);
    result.arm          = CFD_ARM_WIDTH'(values[7]);
    result.window       = CFD_WINDOW_WIDTH'(values[8]);
    result.record_start = values[9][0];
    result.event_open   = values[10][0];
    result.report       = values[11][0];
    result.early        = values[12][0];
    result.peak         = values[13][0];
    return result;
  endfunction

  // Trigger marks of the samples in flight, oldest first
  hdq_trig_t marks_pending[$];

  initial begin
    string word;
    int    count;
    line_t line;

    errors  = 0;
    reports = 0;
    if (!$value$plusargs("dir=%s", run_dir)) $fatal(1, "no +dir");
    stimulus = $fopen({run_dir, "/stimulus.txt"}, "r");
    if (stimulus == 0) $fatal(1, "cannot open %s/stimulus.txt", run_dir);
    count = $fscanf(stimulus, "%s %d %d", word, samples, start_time);
    if (count != 3 || word != "HEAD") $fatal(1, "stimulus: bad header");
    report_log = $fopen({run_dir, "/report.log"}, "w");
    if (report_log == 0) $fatal(1, "cannot write %s/report.log", run_dir);

    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel] = CH_CFG_RESET;
    end
    cfg.sys = SYS_CFG_RESET;
    shaped = '0;
    trig = '0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n <= 1'b1;

    for (int cycle = 0; cycle < samples * NUM_SLOTS + DRAIN_CYCLES; cycle++) begin
      int        n;
      int        slot;
      hdq_trig_t mark;
      @(posedge clk);
      n    = cycle / NUM_SLOTS;
      slot = cycle % NUM_SLOTS;
      mark = '0;
      if (n < samples) begin
        line = read_line(stimulus, cycle);
        shaped <= '{
            valid: line.valid,
            slot: SLOT_WIDTH'(slot),
            index: INDEX_WIDTH'(n),
            fast: '0,
            fast_sum: line.fast_sum,
            fast_shift: line.fast_shift,
            trap: '0,
            saturated: line.saturated,
            settled: 1'b1,
            restart: line.restart,
            acq: 1'b1
        };
        cfg.ch[LANE*NUM_SLOTS+slot].cfd_delay <= line.delay;
        cfg.ch[LANE*NUM_SLOTS+slot].cfd_fraction <= line.fraction;
        cfg.ch[LANE*NUM_SLOTS+slot].cfd_arm <= line.arm;
        cfg.ch[LANE*NUM_SLOTS+slot].cfd_window <= line.window;
        mark.valid        = line.valid;
        mark.slot         = SLOT_WIDTH'(slot);
        mark.sample_time  = EVENT_TIME_WIDTH'(start_time + n);
        mark.record_start = line.record_start;
        mark.event_open   = line.event_open;
        mark.peak         = line.peak;
        mark.report       = line.report;
        mark.report_early = line.report && line.early;
        mark.forced_close = line.report && line.early;
      end else begin
        shaped <= '0;
      end
      marks_pending.push_back(mark);
      if (marks_pending.size() > TRIGGER_LAG) begin
        trig <= marks_pending.pop_front();
      end else begin
        trig <= '0;
      end

      if (report.valid) begin
        reports++;
        if (report.event_data.channel / NUM_SLOTS != LANE) begin
          errors++;
          $error("report of channel %0d on lane %0d", report.event_data.channel, LANE);
        end
        $fwrite(report_log, "%0d %0d %0d %0d %0d %0d %0d\n", cycle, report.event_data.channel,
                report.event_data.stime_lsb, report.event_data.ptime, report.event_data.fraction,
                report.event_data.flags.no_cfd, report.event_data.flags.forced_close);
      end
    end
    $fclose(report_log);
    $fclose(stimulus);
    $display("%0d samples, %0d reports", samples, reports);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
