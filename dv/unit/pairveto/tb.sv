// Veto stage unit test: random and directed opens against an interval model of the veto rule
module tb;
  import hdq_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  hdq_cfg_t                          cfg;
  hdq_report_t    [   NUM_LANES-1:0] lane_report;
  hdq_ch_status_t [   NUM_LANES-1:0] lane_status;
  hdq_report_t    [   NUM_LANES-1:0] admit_report;
  logic           [NUM_CHANNELS-1:0] merged_inc;
  logic           [NUM_CHANNELS-1:0] vetoed_inc;

  hdq_pairveto dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .lane_report (lane_report),
      .lane_status (lane_status),
      .admit_report(admit_report),
      .merged_inc  (merged_inc),
      .vetoed_inc  (vetoed_inc)
  );

  // In the lane a report leaves the pulse stage five cycles after the trigger's
  // status of its report sample, and we keep that spacing here.
  localparam int ReportLatency = 5;
  localparam int CpdChannel = 15;

  // Stimulus state, per channel
  int unsigned period = 0;
  int          cpd_opens          [NUM_CHANNELS] [$];
  int          event_open_period  [NUM_CHANNELS];
  int          report_period      [NUM_CHANNELS];
  logic        pending            [NUM_CHANNELS];
  int          window;
  int unsigned open_percent;
  int          errors = 0;
  int unsigned events = 0;
  int unsigned vetoes = 0;
  int unsigned discards = 0;
  int unsigned quick_reopens = 0;

  // Directed stimulus: open periods per channel and a fixed open-to-report gap
  logic        directed = 1'b0;
  int          planned_opens      [NUM_CHANNELS] [$];
  int          planned_report_gap;

  // The verdict is worked out when the report is checked, because a CPD open in a
  // later slot of the report period still falls in the window.
  typedef struct {
    int   channel;
    int   open_period;
    logic vetoed;
  } expected_t;

  expected_t   expected   [NUM_CHANNELS] [            $];
  hdq_report_t report_pipe[   NUM_LANES] [ReportLatency];
  logic        seen_veto  [int];
  int          last_report[NUM_CHANNELS];

  function automatic int event_key(int channel, int open_period);
    return open_period * NUM_CHANNELS + channel;
  endfunction

  function automatic logic model_veto(int channel, int open_period);
    if (cfg.sys.cpd_mask[channel]) return 1'b0;
    for (int cpd = 0; cpd < NUM_CHANNELS; cpd++) begin
      if (!cfg.sys.cpd_mask[cpd] || !cfg.ch[cpd].enable) continue;
      for (int i = 0; i < cpd_opens[cpd].size(); i++) begin
        if (cpd_opens[cpd][i] >= open_period - window && cpd_opens[cpd][i] <= open_period + window)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic open_due(int channel);
    if (directed) begin
      if (planned_opens[channel].size() != 0 && planned_opens[channel][0] == int'(period)) begin
        void'(planned_opens[channel].pop_front());
        return 1'b1;
      end
      return 1'b0;
    end
    return $urandom_range(999) < open_percent;
  endfunction

  // One slot a cycle on every lane
  logic [1:0] slot = 2'd0;

  always @(negedge clk) begin
    if (!rst_n) begin
      lane_status = '0;
      lane_report = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int stage = 0; stage < ReportLatency; stage++) begin
          report_pipe[lane][stage] = '0;
        end
      end
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int channel;
        hdq_report_t report;
        channel = lane * NUM_SLOTS + int'(slot);
        lane_status[lane] = '0;
        report = '0;
        lane_status[lane].valid = 1'b1;
        lane_status[lane].slot = slot;
        lane_status[lane].index = 8'(period);

        // A report once the verdict is due, else maybe an open
        if (pending[channel] && period >= report_period[channel]) begin
          expected_t exp;
          report.valid = 1'b1;
          report.event_data.channel = 4'(channel);
          report.event_data.ptime = 24'(event_open_period[channel]);
          exp.channel = channel;
          exp.open_period = event_open_period[channel];
          exp.vetoed = 1'b0;
          expected[channel].push_back(exp);
          pending[channel] = 1'b0;
          last_report[channel] = int'(period);
        end else if (open_due(channel)) begin
          lane_status[lane].schmitt_open = 1'b1;
          if (cfg.sys.cpd_mask[channel]) begin
            cpd_opens[channel].push_back(period);
          end else if (!pending[channel]) begin
            lane_status[lane].event_open = 1'b1;
            pending[channel] = 1'b1;
            event_open_period[channel] = period;
            if (int'(period) - last_report[channel] <= 2) quick_reopens++;
            if (directed) begin
              report_period[channel] = period + planned_report_gap;
            end else begin
              report_period[channel] = period + window + $urandom_range(3);
              if (report_period[channel] == int'(period)) report_period[channel]++;
            end
          end
        end

        lane_report[lane] = report_pipe[lane][ReportLatency-1];
        for (int stage = ReportLatency - 1; stage > 0; stage--) begin
          report_pipe[lane][stage] = report_pipe[lane][stage-1];
        end
        report_pipe[lane][0] = report;
      end
      if (slot == 2'd3) period++;
      slot = slot + 1'b1;
    end
  end

  // Checker
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (admit_report[lane].valid) begin
          int channel;
          expected_t exp;
          channel = admit_report[lane].event_data.channel;
          if (expected[channel].size() == 0) begin
            $error("unexpected report on channel %0d", channel);
            errors++;
          end else begin
            exp = expected[channel].pop_front();
            exp.vetoed = model_veto(channel, exp.open_period);
            events++;
            seen_veto[event_key(channel, exp.open_period)] =
                admit_report[lane].event_data.flags.veto;
            if (exp.vetoed && cfg.sys.veto_discard) begin
              $error("channel %0d open %0d: vetoed report should have been discarded", channel,
                     exp.open_period);
              errors++;
            end else if (admit_report[lane].event_data.flags.veto != exp.vetoed) begin
              $error("channel %0d open %0d: veto flag %0d, expected %0d", channel, exp.open_period,
                     admit_report[lane].event_data.flags.veto, exp.vetoed);
              errors++;
            end
            if (exp.vetoed) vetoes++;
          end
        end
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (vetoed_inc[channel] && cfg.sys.veto_discard) begin
          expected_t exp;
          if (expected[channel].size() == 0 || !model_veto(
                  channel, expected[channel][0].open_period
              )) begin
            $error("channel %0d: discard count without a vetoed report", channel);
            errors++;
          end else begin
            exp = expected[channel].pop_front();
            seen_veto[event_key(channel, exp.open_period)] = 1'b1;
            discards++;
            events++;
          end
        end
      end
    end
  end

  task automatic start_case(input int new_window, input logic discard);
    rst_n = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cpd_opens[channel].delete();
      expected[channel].delete();
      planned_opens[channel].delete();
      pending[channel] = 1'b0;
      last_report[channel] = -100;
    end
    seen_veto.delete();
    window = new_window;
    cfg.sys.veto_discard = discard;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel].veto_window = 10'(window);
    end
    period = 0;
    slot   = 2'd0;
    repeat (3) @(negedge clk);
  endtask

  task automatic finish_case();
    open_percent = 0;
    repeat ((window + planned_report_gap + 40) * 4) @(negedge clk);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (expected[channel].size() != 0 || pending[channel]) begin
        $error("channel %0d: %0d reports missing", channel, expected[channel].size());
        errors++;
      end
    end
  endtask

  task automatic run_case(input int new_window, input logic discard, input int unsigned percent,
                          input int unsigned periods);
    directed = 1'b0;
    planned_report_gap = 0;
    start_case(new_window, discard);
    open_percent = percent;
    rst_n = 1'b1;
    repeat (periods * 4) @(negedge clk);
    finish_case();
  endtask

  // Two events of every non-CPD channel, the second opening `gap` periods after
  // the first one's report (trigger settings ND=16, PD=40, PG=8, RQ=FQ=1, VW=2,
  // so R = o + 48). The CPD opens either with the second event or two periods
  // before the first, and each event must keep the verdict of its own window.
  task automatic run_reopen_case(input int gap, input logic cpd_with_second);
    localparam int FirstOpen = 20;
    localparam int ReportGap = 48;
    int second_open;
    int cpd_period;
    int checked_before;
    directed = 1'b1;
    planned_report_gap = ReportGap;
    start_case(2, 1'b0);
    second_open = FirstOpen + ReportGap + gap;
    cpd_period  = cpd_with_second ? second_open : FirstOpen - 2;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel == CpdChannel) begin
        planned_opens[channel].push_back(cpd_period);
      end else begin
        planned_opens[channel].push_back(FirstOpen);
        planned_opens[channel].push_back(second_open);
      end
    end
    checked_before = int'(events);
    rst_n = 1'b1;
    repeat ((second_open + 1) * 4) @(negedge clk);
    finish_case();

    if (int'(events) - checked_before != 2 * (NUM_CHANNELS - 1)) begin
      $error("reopen gap %0d: %0d reports checked, expected %0d", gap,
             int'(events) - checked_before, 2 * (NUM_CHANNELS - 1));
      errors++;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel == CpdChannel) continue;
      if (!seen_veto.exists(
              event_key(channel, FirstOpen)
          ) || !seen_veto.exists(
              event_key(channel, second_open)
          )) begin
        $error("reopen gap %0d: channel %0d lost a report", gap, channel);
        errors++;
      end else if (seen_veto[event_key(
              channel, FirstOpen
          )] != !cpd_with_second || seen_veto[event_key(
              channel, second_open
          )] != cpd_with_second) begin
        $error("reopen gap %0d, CPD at %0d: channel %0d flags %0d then %0d", gap, cpd_period,
               channel, seen_veto[event_key(channel, FirstOpen)], seen_veto[event_key(
               channel, second_open)]);
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel] = CH_CFG_RESET;
    end
    cfg.sys = SYS_CFG_RESET;

    cfg.sys.cpd_mask = 16'h8000;
    for (int gap = 1; gap <= 3; gap++) begin
      run_reopen_case(gap, 1'b1);
      run_reopen_case(gap, 1'b0);
    end

    cfg.sys.cpd_mask = 16'h8001;
    run_case(0, 1'b0, 20, 3000);
    run_case(16, 1'b0, 10, 3000);
    run_case(2, 1'b0, 30, 3000);
    run_case(100, 1'b1, 2, 4000);
    cfg.sys.cpd_mask  = 16'h0420;
    cfg.ch[10].enable = 1'b0;
    run_case(1023, 1'b0, 1, 6000);
    run_case(5, 1'b1, 30, 3000);

    $display("events %0d vetoed %0d discarded %0d quick reopens %0d", events, vetoes, discards,
             quick_reopens);
    if (vetoes == 0 || vetoes == events || discards == 0 || quick_reopens == 0) begin
      $error("veto cases not exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #5ms;
    $fatal(1, "watchdog");
  end
endmodule
