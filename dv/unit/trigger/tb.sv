// Unit testbench of the trigger and pulse stages of one lane. The moving sum for
// the constant-fraction timing is held at zero, so every event leaves with NO_CFD.
module tb;
  import hdq_pkg::*;

  localparam int unsigned LANE = 1;
  localparam int unsigned MAX_SAMPLES = 20000;
  localparam int unsigned CFG_FIELDS = 16;
  localparam int unsigned MAX_OUTPUT_LATENCY = 16;
  localparam int unsigned DRAIN_CYCLES = 40;

  typedef int cfg_values_t[CFG_FIELDS];

  typedef struct {
    string       kind;
    int sample;
    int          slot;
    cfg_values_t values;
  } command_t;

  typedef struct {
    int n;
    int slot;
    longint cycle;
  } sample_tag_t;

  logic                           clk;
  logic                           rst_n;
  hdq_cfg_t                       cfg;
  logic                           acq_enable;
  logic           [NUM_SLOTS-1:0] ch_restart;
  logic           [NUM_SLOTS-1:0] force_apply;
  hdq_time_t                      time_code;
  hdq_shaped_t                    shaped;
  hdq_gate_t                      gate;
  hdq_trig_t                      trig;
  hdq_cfd_t                       cfd;
  hdq_ch_status_t                 status;
  hdq_report_t                    report;

  hdq_trigger #(
      .LANE(LANE)
  ) u_trigger (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .ch_restart (ch_restart),
      .force_apply(force_apply),
      .time_code  (time_code),
      .shaped     (shaped),
      .gate       (gate),
      .trig       (trig),
      .status     (status)
  );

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

  // Stimulus
  int num_samples;
  int start_index;
  int lead;
  int lead_phase;
  int invalid_head;
  int init_settle;
  cfg_values_t initial_values[NUM_SLOTS];
  command_t commands[$];
  shortint fast_value[MAX_SAMPLES][NUM_SLOTS];
  longint trap_value[MAX_SAMPLES][NUM_SLOTS];
  bit saturated_value[MAX_SAMPLES][NUM_SLOTS];

  string run_dir;
  int samples_log;
  int status_log;
  int gate_log;
  int report_log;
  int apply_log;
  int errors;

  task automatic fail(input string message);
    errors++;
    $error("%s", message);
  endtask

  task automatic read_stimulus();
    int    handle;
    string word;
    int    count;
    int    n;
    int    valid;
    handle = $fopen({run_dir, "/stimulus.txt"}, "r");
    if (handle == 0) $fatal(1, "cannot open %s/stimulus.txt", run_dir);
    count = $fscanf(
        handle,
        "%s %d %d %d %d %d %d",
        word,
        num_samples,
        start_index,
        lead,
        lead_phase,
        invalid_head,
        init_settle
    );
    if (count != 7 || word != "HEAD") $fatal(1, "stimulus: bad header");
    if (num_samples > MAX_SAMPLES) $fatal(1, "stimulus: %0d samples is too many", num_samples);
    forever begin
      command_t command;
      count = $fscanf(handle, "%s", word);
      if (count != 1) $fatal(1, "stimulus: unexpected end");
      if (word == "END") break;
      command.kind = word;
      if (word == "INIT") begin
        int init_slot;
        void'($fscanf(handle, "%d", init_slot));
        for (int field = 0; field < CFG_FIELDS; field++) begin
          void'($fscanf(handle, "%d", initial_values[init_slot][field]));
        end
        continue;
      end
      void'($fscanf(handle, "%d", command.sample));
      if (word == "SET") begin
        void'($fscanf(handle, "%d", command.slot));
        foreach (command.values[field]) void'($fscanf(handle, "%d", command.values[field]));
      end else if (word == "FORCE" || word == "ACQ") begin
        void'($fscanf(handle, "%d", command.slot));
      end else if (word != "COMMIT") begin
        $fatal(1, "stimulus: unknown command %s", word);
      end
      commands.push_back(command);
    end
    for (int sample = 0; sample < num_samples; sample ++) begin
      count = $fscanf(handle, "%s %d %d", word, n, valid);
      if (count != 3 || word != "S" || n != sample)
        $fatal(1, "stimulus: bad sample line %0d", sample);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        int fast;
        int fast_sub;
        longint trap;
        int saturated;
        count = $fscanf(handle, "%d %d %d %d", fast, fast_sub, trap, saturated);
        if (count != 4) $fatal(1, "stimulus: short sample line %0d", sample);
        fast_value[sample][slot] = shortint'(fast);
        trap_value[sample][slot] = trap;
        saturated_value[sample][slot] = saturated[0];
      end
    end
    $fclose(handle);
  endtask

  function automatic hdq_ch_cfg_t to_cfg(input cfg_values_t values);
    hdq_ch_cfg_t result;
    result                 = CH_CFG_RESET;
    result.enable          = values[0][0];
    result.thr_lo          = 16'(values[1]);
    result.thr_hi          = 16'(values[2]);
    result.rise            = 8'(values[3]);
    result.flat            = 8'(values[4]);
    result.rise_qual       = 8'(values[5]);
    result.fall_qual       = 8'(values[6]);
    result.normal_deadtime = 16'(values[7]);
    result.sat_holdoff     = 16'(values[8]);
    result.max_duration    = 16'(values[9]);
    result.peak_delay      = 10'(values[10]);
    result.pileup_guard    = 8'(values[11]);
    result.energy_shift    = 5'(values[12]);
    result.veto_window     = 10'(values[13]);
    result.trim            = 14'(values[14]);
    result.cfd_window      = 8'(values[15]);
    return result;
  endfunction

  // Settings that restart the front end when a new set changes them
  function automatic bit front_end_changed(input hdq_ch_cfg_t old_cfg, input hdq_ch_cfg_t new_cfg);
    return old_cfg.enable != new_cfg.enable || old_cfg.rise != new_cfg.rise
        || old_cfg.flat != new_cfg.flat || old_cfg.trim != new_cfg.trim;
  endfunction

  // Clock and cycle count
  longint cycle;
  longint first_cycle;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // Emulated control: shadow, pending and active sets
  hdq_ch_cfg_t shadow_cfg    [NUM_SLOTS];
  hdq_ch_cfg_t pending_cfg   [NUM_SLOTS];
  bit          pending       [NUM_SLOTS];
  int          commit_sample;
  bit          apply_due     [NUM_SLOTS];
  int          apply_sample  [NUM_SLOTS];

  // Emulated front end
  //
  // settled is low from the sample at which a restart or reacquisition reaches the
  // front end, three samples after the trigger takes a restart and four after a forced
  // close, for 8 to 70 samples. Earlier lows run on beside it, as a new restart does
  // not end them. Half the time an earlier low still to come ends instead somewhere up
  // to that sample, as when an earlier restart settles just ahead of the new one.
  localparam int unsigned SETTLE_WINDOWS = 4;

  int settle_low_from[NUM_SLOTS] [SETTLE_WINDOWS];
  int settle_low_to  [NUM_SLOTS] [SETTLE_WINDOWS];
  int settle_next    [NUM_SLOTS];

  task automatic schedule_settle(input int slot, input int from);
    for (int window = 0; window < SETTLE_WINDOWS; window++) begin
      int lowest;
      lowest = (settle_low_from[slot][window] > driven_sample) ?
          settle_low_from[slot][window] + 1 : driven_sample + 1;
      if (settle_low_to[slot][window] > from && lowest <= from && $urandom_range(0, 1) == 1) begin
        settle_low_to[slot][window] = $urandom_range(lowest, from);
      end
    end
    settle_low_from[slot][settle_next[slot]] = from;
    settle_low_to[slot][settle_next[slot]] = from + $urandom_range(8, 70);
    settle_next[slot] = (settle_next[slot] + 1) % SETTLE_WINDOWS;
  endtask

  function automatic bit settle_low(input int slot, input int n);
    for (int window = 0; window < SETTLE_WINDOWS; window++) begin
      if (n >= settle_low_from[slot][window] && n < settle_low_to[slot][window]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Samples driven and not yet seen at the outputs
  sample_tag_t status_expected[$];
  sample_tag_t gate_expected  [$];
  int          driven_sample;
  int          driven_slot;
  int          reports_seen;

  function automatic int sample_of(input logic [INDEX_WIDTH-1:0] index);
    logic [INDEX_WIDTH-1:0] back;
    back = INDEX_WIDTH'(start_index + driven_sample) - index;
    return driven_sample - int'(back);
  endfunction

  // Inputs for the next cycle, as the registers upstream would drive them
  task automatic drive_cycle();
    int n;
    int slot;
    int command_index;
    ch_restart  <= '0;
    force_apply <= '0;
    if (cycle < first_cycle) return;

    n    = int'((cycle - first_cycle) / NUM_SLOTS);
    slot = int'((cycle - first_cycle) % NUM_SLOTS);

    // Control for the sample that reaches the trigger's first stage this cycle
    if (cycle > first_cycle) begin
      int s0_slot;
      int s0_sample;
      s0_slot   = (slot + NUM_SLOTS - 1) % NUM_SLOTS;
      s0_sample = (slot == 0) ? n - 1 : n;
      if (apply_due[s0_slot]) begin
        bit restart;
        restart = front_end_changed(cfg.ch[LANE*NUM_SLOTS+s0_slot], pending_cfg[s0_slot]);
        cfg.ch[LANE*NUM_SLOTS+s0_slot] <= pending_cfg[s0_slot];
        ch_restart[s0_slot] <= restart;
        pending[s0_slot]   = 1'b0;
        apply_due[s0_slot] = 1'b0;
        $fdisplay(apply_log, "A %0d %0d %0d", apply_sample[s0_slot], s0_slot, restart);
        if (restart) schedule_settle(s0_slot, apply_sample[s0_slot] + 3);
      end
      foreach (commands[index]) begin
        if (commands[index].kind == "FORCE" && commands[index].sample == s0_sample
            && commands[index].slot == s0_slot && pending[s0_slot]) begin
          bit restart;
          restart = front_end_changed(cfg.ch[LANE*NUM_SLOTS+s0_slot], pending_cfg[s0_slot]);
          cfg.ch[LANE*NUM_SLOTS+s0_slot] <= pending_cfg[s0_slot];
          ch_restart[s0_slot] <= restart;
          force_apply[s0_slot] <= 1'b1;
          pending[s0_slot] = 1'b0;
          $fdisplay(apply_log, "F %0d %0d %0d", s0_sample, s0_slot, restart);
          schedule_settle(s0_slot, s0_sample + 3);
        end
      end
    end

    if (n >= num_samples) begin
      shaped.valid <= 1'b0;
      return;
    end

    // Shadow writes, commits and acquisition at slot 0 of their sample. ACQ_EN travels
    // with the sample, as the input stage gives it.
    if (slot == 0) begin
      foreach (commands[index]) begin
        if (commands[index].sample != n) continue;
        if (commands[index].kind == "SET") begin
          shadow_cfg[commands[index].slot] = to_cfg(commands[index].values);
        end else if (commands[index].kind == "COMMIT") begin
          pending_cfg   = shadow_cfg;
          commit_sample = n;
          foreach (pending[pending_slot]) pending[pending_slot] = 1'b1;
        end else if (commands[index].kind == "ACQ") begin
          acq_enable = commands[index].slot[0];
        end
      end
    end

    // Sample for the port
    shaped.valid <= n >= invalid_head;
    shaped.slot <= SLOT_WIDTH'(slot);
    shaped.index <= INDEX_WIDTH'(start_index + n);
    shaped.fast <= fast_value[n][slot];
    shaped.fast_sum <= '0;
    shaped.fast_shift <= CH_CFG_RESET.fast_shift;
    shaped.restart <= n <= invalid_head;
    shaped.trap <= TRAP_WIDTH'(trap_value[n][slot]);
    shaped.saturated <= saturated_value[n][slot];
    shaped.acq <= acq_enable;
    shaped.settled <= n >= init_settle && !settle_low(slot, n);
    time_code.sample_count <= TIME_WIDTH'(start_index + n + lead + ((slot >= lead_phase) ? 1 : 0));
    driven_sample = n;
    driven_slot   = slot;
    if (n >= invalid_head) begin
      sample_tag_t tag;
      tag = '{n: n, slot: slot, cycle: cycle};
      status_expected.push_back(tag);
      gate_expected.push_back(tag);
    end
  endtask

  // Logs the sample as the port saw it, half a cycle after it was driven
  task automatic log_driven();
    if (shaped.valid) begin
      $fdisplay(samples_log, "%0d %0d %0d %0d", driven_sample, driven_slot, shaped.settled,
                shaped.acq);
    end
  endtask

  task automatic observe_outputs();
    if (status.valid) begin
      sample_tag_t tag;
      int n;
      n = sample_of(status.index);
      if (status_expected.size() == 0) begin
        fail("status without a driven sample");
      end else begin
        tag = status_expected.pop_front();
        if (tag.n != n || tag.slot != int'(status.slot)) begin
          fail($sformatf(
               "status for sample %0d slot %0d, expected %0d slot %0d",
               n,
               status.slot,
               tag.n,
               tag.slot
               ));
        end
        if (cycle - tag.cycle > MAX_OUTPUT_LATENCY) fail("status too late");
      end
      $fdisplay(status_log, "%0d %0d %0d %0d %0d %0d %0d %0d", n, status.slot, status.live,
                status.idle, status.schmitt_open, status.event_open, status.event_active,
                status.event_saturated);
      if (pending[status.slot] && status.idle && n >= commit_sample && !apply_due[status.slot]) begin
        apply_due[status.slot]    = 1'b1;
        apply_sample[status.slot] = n + 1;
      end
    end
    if (gate.valid) begin
      sample_tag_t tag;
      int n;
      n = sample_of(gate.index);
      if (gate_expected.size() == 0) begin
        fail("gate without a driven sample");
      end else begin
        tag = gate_expected.pop_front();
        if (tag.n != n || tag.slot != int'(gate.slot)) fail("gate out of order");
        if (cycle - tag.cycle > MAX_OUTPUT_LATENCY) fail("gate too late");
      end
      $fdisplay(gate_log, "%0d %0d %0d %0d %0d", n, gate.slot, gate.gate, gate.holdoff,
                gate.reacquire);
      if (gate.reacquire) schedule_settle(int'(gate.slot), n + 4);
    end
    if (report.valid) begin
      reports_seen++;
      if (report.event_data.channel[CHANNEL_WIDTH-1:SLOT_WIDTH] != LANE)
        fail("report of another lane");
      $fdisplay(report_log, "%0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d %0d", cycle,
                report.event_data.channel, report.event_data.event_class,
                report.event_data.flags.piled_up, report.event_data.flags.paired,
                report.event_data.flags.gain_low, report.event_data.flags.veto,
                report.event_data.flags.no_cfd, report.event_data.flags.forced_close,
                report.event_data.payload, report.event_data.stime_lsb, report.event_data.ptime,
                report.event_data.fraction, report.event_data.is_event,
                report.event_data.instance_id);
    end
  endtask

  initial begin
    if (!$value$plusargs("dir=%s", run_dir)) run_dir = ".";
    read_stimulus();
    samples_log = $fopen({run_dir, "/samples.log"}, "w");
    status_log  = $fopen({run_dir, "/status.log"}, "w");
    gate_log    = $fopen({run_dir, "/gate.log"}, "w");
    report_log  = $fopen({run_dir, "/report.log"}, "w");
    apply_log   = $fopen({run_dir, "/apply.log"}, "w");

    cfg         = '0;
    cfg.sys     = SYS_CFG_RESET;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) cfg.ch[channel] = CH_CFG_RESET;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      cfg.ch[LANE*NUM_SLOTS+slot] = to_cfg(initial_values[slot]);
      shadow_cfg[slot] = cfg.ch[LANE*NUM_SLOTS+slot];
      for (int window = 0; window < SETTLE_WINDOWS; window++) begin
        settle_low_from[slot][window] = 0;
        settle_low_to[slot][window]   = 0;
      end
      settle_next[slot] = 0;
    end
    commit_sample = 0;
    acq_enable = 1'b1;
    ch_restart = '0;
    force_apply = '0;
    time_code = '0;
    shaped = '0;
    cycle = 0;
    first_cycle = 5;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    $fdisplay(samples_log, "FIRST %0d", first_cycle);

    repeat (first_cycle + NUM_SLOTS * num_samples + DRAIN_CYCLES) begin
      @(posedge clk);
      cycle++;
      drive_cycle();
      @(negedge clk);
      log_driven();
      observe_outputs();
    end

    if (status_expected.size() != 0)
      fail($sformatf("%0d samples without status", status_expected.size()));
    if (gate_expected.size() != 0)
      fail($sformatf("%0d samples without gate", gate_expected.size()));
    if (reports_seen == 0) fail("no report at all");
    $fclose(samples_log);
    $fclose(status_log);
    $fclose(gate_log);
    $fclose(report_log);
    $fclose(apply_log);
    if (errors != 0) $fatal(1, "%0d errors", errors);
    $display("%0d samples, %0d reports", num_samples, reports_seen);
    $display("TEST PASSED");
    $finish;
  end

endmodule
