// Veto stage unit test: random opens against an interval model of the veto rule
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

  // Stimulus state, per channel
  int unsigned     period = 0;
  int              cpd_opens[NUM_CHANNELS][$];
  int              event_open_period[NUM_CHANNELS];
  int              report_period[NUM_CHANNELS];
  logic            pending[NUM_CHANNELS];
  int              window;
  int unsigned     open_percent;
  int              errors = 0;
  int unsigned     events = 0;
  int unsigned     vetoes = 0;
  int unsigned     discards = 0;

  typedef struct {
    int   channel;
    int   open_period;
    logic vetoed;
  } expected_t;

  expected_t expected[NUM_CHANNELS][$];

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

  // One slot a cycle on every lane
  logic [1:0] slot = 2'd0;

  always @(negedge clk) begin
    if (!rst_n) begin
      lane_status = '0;
      lane_report = '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int channel;
        channel = lane * NUM_SLOTS + slot;
        lane_status[lane] = '0;
        lane_report[lane] = '0;
        lane_status[lane].valid = 1'b1;
        lane_status[lane].slot  = slot;
        lane_status[lane].index = 8'(period);

        // A report once the verdict is due
        if (pending[channel] && period >= report_period[channel]) begin
          expected_t exp;
          lane_report[lane].valid = 1'b1;
          lane_report[lane].event_data.channel = 4'(channel);
          lane_report[lane].event_data.ptime = 24'(event_open_period[channel]);
          exp.channel = channel;
          exp.open_period = event_open_period[channel];
          exp.vetoed = model_veto(channel, event_open_period[channel]);
          expected[channel].push_back(exp);
          pending[channel] = 1'b0;
        end else if ($urandom_range(999) < open_percent) begin
          lane_status[lane].schmitt_open = 1'b1;
          if (cfg.sys.cpd_mask[channel]) begin
            cpd_opens[channel].push_back(period);
          end else if (!pending[channel]) begin
            lane_status[lane].event_open = 1'b1;
            pending[channel] = 1'b1;
            event_open_period[channel] = period;
            report_period[channel] = period + window + 1 + $urandom_range(3);
          end
        end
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
            events++;
            if (exp.vetoed && cfg.sys.veto_discard) begin
              $error("channel %0d open %0d: vetoed report should have been discarded", channel,
                     exp.open_period);
              errors++;
            end else if (admit_report[lane].event_data.flags.veto != exp.vetoed) begin
              $error("channel %0d open %0d: veto flag %0d, expected %0d", channel,
                     exp.open_period, admit_report[lane].event_data.flags.veto, exp.vetoed);
              errors++;
            end
            if (exp.vetoed) vetoes++;
          end
        end
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (vetoed_inc[channel] && cfg.sys.veto_discard) begin
          expected_t exp;
          if (expected[channel].size() == 0 || !expected[channel][0].vetoed) begin
            $error("channel %0d: discard count without a vetoed report", channel);
            errors++;
          end else begin
            exp = expected[channel].pop_front();
            discards++;
            events++;
          end
        end
      end
    end
  end

  task automatic run_case(input int new_window, input logic discard, input int unsigned percent,
                          input int unsigned periods);
    rst_n = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cpd_opens[channel].delete();
      expected[channel].delete();
      pending[channel] = 1'b0;
    end
    window = new_window;
    open_percent = percent;
    cfg.sys.veto_discard = discard;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel].veto_window = 10'(window);
    end
    period = 0;
    slot = 2'd0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (periods * 4) @(negedge clk);
    open_percent = 0;
    repeat ((window + 20) * 4) @(negedge clk);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (expected[channel].size() != 0 || pending[channel]) begin
        $error("channel %0d: %0d reports missing", channel, expected[channel].size());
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
    cfg.sys.cpd_mask = 16'h8001;

    run_case(0, 1'b0, 20, 3000);
    run_case(16, 1'b0, 10, 3000);
    run_case(100, 1'b1, 2, 4000);
    cfg.sys.cpd_mask = 16'h0420;
    cfg.ch[10].enable = 1'b0;
    run_case(1023, 1'b0, 1, 6000);
    run_case(5, 1'b1, 30, 3000);

    $display("events %0d vetoed %0d discarded %0d", events, vetoes, discards);
    if (vetoes == 0 || vetoes == events || discards == 0) begin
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
