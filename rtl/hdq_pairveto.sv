// Dual-gain pairing and anticoincidence veto across the sixteen channels.
// We collect every Schmitt open of one sample period from the four lanes. The pairing
// unit matches the period's events and marks each report as it enters, kept or absorbed.
// For the veto we keep for each channel the periods since its last open and give each
// new event a verdict: vetoed if a CPD channel opened within VETO_WINDOW before it, or
// opens while its countdown runs. Reports wait a fixed number of cycles so the verdict
// is final when they pass, and an absorbed report then counts in MERGED only.
module hdq_pairveto
  import hdq_pkg::*;
#(
    // Cycles a report waits; covers the verdict pipeline behind the trigger's status
    parameter int unsigned REPORT_DELAY = VETO_REPORT_DELAY
) (
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t cfg,

    input hdq_report_t    [NUM_LANES-1:0] lane_report,
    input hdq_ch_status_t [NUM_LANES-1:0] lane_status,

    output hdq_report_t [   NUM_LANES-1:0] admit_report,
    output logic        [NUM_CHANNELS-1:0] merged_inc,
    output logic        [NUM_CHANNELS-1:0] vetoed_inc
);

  localparam int unsigned SinceWidth = 11;
  localparam logic [SinceWidth-1:0] SinceMax = '1;
  localparam int unsigned WindowWidth = 10;

  // Opens of one sample period
  //
  // A period ends when the sample index on the status stream changes, in the cycle of
  // the next period's first status, valid or not. The veto's ages and the pairing
  // window therefore count sample periods even while lanes are invalid.
  logic [NUM_CHANNELS-1:0] collect_open;
  logic [NUM_CHANNELS-1:0] collect_event;
  logic [ INDEX_WIDTH-1:0] index_last;
  logic                    period_done;
  logic [NUM_CHANNELS-1:0] period_open;
  logic [NUM_CHANNELS-1:0] period_event;

  assign period_done  = lane_status[0].index != index_last;
  assign period_open  = collect_open;
  assign period_event = collect_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_open  <= '0;
      collect_event <= '0;
      index_last    <= '0;
    end else begin
      logic [NUM_CHANNELS-1:0] open_now;
      logic [NUM_CHANNELS-1:0] event_now;
      open_now  = period_done ? '0 : collect_open;
      event_now = period_done ? '0 : collect_event;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_status[lane].valid && lane_status[lane].schmitt_open) begin
          open_now[lane*NUM_SLOTS+32'(lane_status[lane].slot)]  = 1'b1;
          event_now[lane*NUM_SLOTS+32'(lane_status[lane].slot)] = lane_status[lane].event_open;
        end
      end
      collect_open  <= open_now;
      collect_event <= event_now;
      index_last    <= lane_status[0].index;
    end
  end

  // Periods since each channel's last open, and the CPD view of them
  logic [NUM_CHANNELS-1:0][SinceWidth-1:0] since;
  logic [NUM_CHANNELS-1:0][SinceWidth-1:0] cpd_since;
  logic [NUM_CHANNELS-1:0]                 cpd_active;
  logic                                    cpd_open;
  logic                                    since_done;
  logic [NUM_CHANNELS-1:0]                 since_event;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cpd_active[channel] = cfg.sys.cpd_mask[channel] && cfg.ch[channel].enable;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since       <= {NUM_CHANNELS{SinceMax}};
      cpd_since   <= {NUM_CHANNELS{SinceMax}};
      cpd_open    <= 1'b0;
      since_done  <= 1'b0;
      since_event <= '0;
    end else begin
      since_done <= period_done;
      if (period_done) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          logic [SinceWidth-1:0] next_since;
          if (period_open[channel]) begin
            next_since = '0;
          end else if (since[channel] != SinceMax) begin
            next_since = since[channel] + 1'b1;
          end else begin
            next_since = SinceMax;
          end
          since[channel]     <= next_since;
          cpd_since[channel] <= cpd_active[channel] ? next_since : SinceMax;
        end
        cpd_open    <= |(period_open & cpd_active);
        since_event <= period_event;
      end
    end
  end

  // Nearest CPD open, two tree levels a stage
  logic [             3:0][SinceWidth-1:0] min_quarter;
  logic [  SinceWidth-1:0]                 min_since;
  logic                                    quarter_done;
  logic                                    min_done;
  logic                                    quarter_cpd_open;
  logic                                    min_cpd_open;
  logic [NUM_CHANNELS-1:0]                 quarter_event;
  logic [NUM_CHANNELS-1:0]                 min_event;

  function automatic logic [SinceWidth-1:0] min2(input logic [SinceWidth-1:0] a,
                                                 input logic [SinceWidth-1:0] b);
    return (a < b) ? a : b;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      min_quarter      <= '0;
      min_since        <= SinceMax;
      quarter_done     <= 1'b0;
      min_done         <= 1'b0;
      quarter_cpd_open <= 1'b0;
      min_cpd_open     <= 1'b0;
      quarter_event    <= '0;
      min_event        <= '0;
    end else begin
      quarter_done     <= since_done;
      quarter_cpd_open <= cpd_open;
      quarter_event    <= since_event;
      for (int quarter = 0; quarter < 4; quarter++) begin
        min_quarter[quarter] <= min2(
            min2(
                cpd_since[4*quarter], cpd_since[4*quarter+1]
            ),
            min2(
                cpd_since[4*quarter+2], cpd_since[4*quarter+3])
        );
      end

      min_done <= quarter_done;
      min_cpd_open <= quarter_cpd_open;
      min_event <= quarter_event;
      min_since <= min2(min2(min_quarter[0], min_quarter[1]), min2(min_quarter[2], min_quarter[3]));
    end
  end

  // Verdicts, two entries a channel
  //
  // With a short rise qualification a channel can open its next event in the
  // sample after its report, while that report is still in the delay below. Each
  // open therefore writes the entry after the previous one and each report reads
  // the oldest, so the next event cannot overwrite a verdict still on its way.
  localparam int unsigned NumEntries = 2;

  logic [NUM_CHANNELS-1:0][ NumEntries-1:0] verdict;
  logic [NUM_CHANNELS-1:0]                  open_entry;
  logic [NUM_CHANNELS-1:0]                  report_entry;
  logic [NUM_CHANNELS-1:0][WindowWidth-1:0] countdown;

  // A report ends its event's countdown after the update of its report point's period.
  // That update comes at M(R) + 25, and the report enters at M(R) + s + 23, so on slots
  // 0 and 1 one more update is let through. Only a report sent early by a forced apply
  // still has a countdown running, and CPD opens after its report point do not count.
  logic [NUM_CHANNELS-1:0]                  countdown_stop;
  logic [NUM_CHANNELS-1:0]                  stop_after_next;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      verdict         <= '0;
      open_entry      <= '0;
      countdown       <= '0;
      countdown_stop  <= '0;
      stop_after_next <= '0;
    end else begin
      if (min_done) begin
        for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
          if (min_event[channel]) begin
            verdict[channel][open_entry[channel]] <=
                SinceWidth'(cfg.ch[channel].veto_window) >= min_since;
            countdown[channel] <= cfg.ch[channel].veto_window;
            open_entry[channel] <= !open_entry[channel];
            countdown_stop[channel] <= 1'b0;
          end else if (countdown_stop[channel] && !stop_after_next[channel]) begin
            countdown[channel] <= '0;
            countdown_stop[channel] <= 1'b0;
          end else if (countdown[channel] != '0) begin
            countdown[channel] <= countdown[channel] - 1'b1;
            if (min_cpd_open) begin
              verdict[channel][!open_entry[channel]] <= 1'b1;
            end
          end
          stop_after_next[channel] <= 1'b0;
        end
      end
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_report[lane].valid) begin
          countdown_stop[lane_report[lane].event_data.channel] <= 1'b1;
          stop_after_next[lane_report[lane].event_data.channel] <=
              lane_report[lane].event_data.channel[SLOT_WIDTH-1:0] < SLOT_WIDTH'(2);
        end
      end
    end
  end

  // Pairing, decided as each report enters
  hdq_pair_verdict_t [NUM_LANES-1:0] pair_verdict;

  hdq_pair u_pair (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .period_done (period_done),
      .period_event(period_event),
      .lane_status (lane_status),
      .lane_report (lane_report),
      .pair_verdict(pair_verdict)
  );

  // Reports wait for the veto verdict
  logic              [REPORT_DELAY:0][NUM_LANES-1:0] delay_valid;
  logic              [REPORT_DELAY:0][NUM_LANES-1:0] delay_early;
  hdq_event_t        [REPORT_DELAY:0][NUM_LANES-1:0] delay_event;
  hdq_pair_verdict_t [REPORT_DELAY:0][NUM_LANES-1:0] delay_pair;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_delay_in
    assign delay_valid[0][lane] = lane_report[lane].valid;
    assign delay_early[0][lane] = lane_report[lane].early;
    assign delay_event[0][lane] = lane_report[lane].event_data;
    assign delay_pair[0][lane]  = pair_verdict[lane];
  end

  for (genvar stage = 0; stage < REPORT_DELAY; stage++) begin : g_report_pipe
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        delay_valid[stage+1] <= '0;
        delay_early[stage+1] <= '0;
        delay_event[stage+1] <= '0;
        delay_pair[stage+1]  <= '0;
      end else begin
        delay_valid[stage+1] <= delay_valid[stage];
        delay_early[stage+1] <= delay_early[stage];
        delay_pair[stage+1]  <= delay_pair[stage];
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (delay_valid[stage][lane]) begin
            delay_event[stage+1][lane] <= delay_event[stage][lane];
          end
        end
      end
    end
  end

  // Absorb, flag or discard
  //
  // An absorbed report still takes its verdict entry, so the channel's next report
  // reads its own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_report <= '0;
      merged_inc   <= '0;
      vetoed_inc   <= '0;
      report_entry <= '0;
    end else begin
      merged_inc <= '0;
      vetoed_inc <= '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic                                  incoming;
        hdq_event_t                            incoming_event;
        hdq_pair_verdict_t                     incoming_pair;
        logic              [CHANNEL_WIDTH-1:0] channel;
        logic                                  absorbed;
        logic                                  vetoed;
        incoming = delay_valid[REPORT_DELAY][lane];
        incoming_event = delay_event[REPORT_DELAY][lane];
        incoming_pair = delay_pair[REPORT_DELAY][lane];
        channel = incoming_event.channel;
        absorbed = incoming && incoming_pair.absorb;
        vetoed = incoming && !absorbed && verdict[channel][report_entry[channel]]
            && !cfg.sys.cpd_mask[channel];

        admit_report[lane].valid <= incoming && !absorbed && !(vetoed && cfg.sys.veto_discard);
        admit_report[lane].early <= incoming && delay_early[REPORT_DELAY][lane];
        if (incoming) begin
          admit_report[lane].event_data <= incoming_event;
          admit_report[lane].event_data.flags.paired <= incoming_pair.paired;
          admit_report[lane].event_data.flags.gain_low <= incoming_pair.gain_low;
          admit_report[lane].event_data.flags.veto <= vetoed;
          report_entry[channel] <= !report_entry[channel];
        end
        if (absorbed) begin
          merged_inc[channel] <= 1'b1;
        end
        if (vetoed) begin
          vetoed_inc[channel] <= 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert
    a_report_lane_channel :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid |->
        lane_report[lane].event_data.channel[CHANNEL_WIDTH-1:SLOT_WIDTH] == SLOT_WIDTH'(lane))
    else $error("hdq_pairveto: report on lane %0d names a channel of another lane", lane);

    a_status_slots_aligned :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_status[lane].valid && lane_status[0].valid |->
        lane_status[lane].slot == lane_status[0].slot)
    else $error("hdq_pairveto: lane %0d status out of step", lane);
  end

  // An absorbed report never reaches admission and counts in MERGED alone, and every
  // other report reaches admission unless the veto discards it
  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert_pass
    logic [CHANNEL_WIDTH-1:0] channel;
    logic [CHANNEL_WIDTH-1:0] channel_q;
    logic                     absorbed_q;
    logic                     kept_q;

    assign channel = delay_event[REPORT_DELAY][lane].channel;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        channel_q  <= '0;
        absorbed_q <= 1'b0;
        kept_q     <= 1'b0;
      end else begin
        channel_q  <= channel;
        absorbed_q <= delay_valid[REPORT_DELAY][lane] && delay_pair[REPORT_DELAY][lane].absorb;
        kept_q     <= delay_valid[REPORT_DELAY][lane] && !delay_pair[REPORT_DELAY][lane].absorb;
      end
    end

    a_absorbed_counted :
    assert property (@(posedge clk) disable iff (!rst_n)
        absorbed_q |-> !admit_report[lane].valid && merged_inc[channel_q] && !vetoed_inc[channel_q])
    else $error("hdq_pairveto: absorbed report of channel %0d went on", channel_q);

    a_kept_passed :
    assert property (@(posedge clk) disable iff (!rst_n)
        kept_q |-> !merged_inc[channel_q]
          && (admit_report[lane].valid || cfg.sys.veto_discard && vetoed_inc[channel_q]))
    else $error("hdq_pairveto: report of channel %0d neither passed nor discarded", channel_q);

    a_paired_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        admit_report[lane].valid |-> !admit_report[lane].event_data.flags.gain_low
          || admit_report[lane].event_data.flags.paired)
    else $error("hdq_pairveto: GAIN_LOW without PAIRED on lane %0d", lane);
  end

  // Verdict entries held per channel, from the open to the report that reads it
  localparam int unsigned HeldWidth = $clog2(NumEntries + 1);

  logic [NUM_CHANNELS-1:0]                verdict_write;
  logic [NUM_CHANNELS-1:0]                verdict_read;
  logic [NUM_CHANNELS-1:0]                verdict_read_due;
  logic [NUM_CHANNELS-1:0][HeldWidth-1:0] entries_held;

  always_comb begin
    verdict_write = min_done ? min_event : '0;
    verdict_read = '0;
    verdict_read_due = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (delay_valid[REPORT_DELAY][lane]) begin
        verdict_read[delay_event[REPORT_DELAY][lane].channel] = 1'b1;
        verdict_read_due[delay_event[REPORT_DELAY][lane].channel] =
            !delay_early[REPORT_DELAY][lane];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries_held <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        entries_held[channel] <= entries_held[channel] + HeldWidth'(verdict_write[channel])
                               - HeldWidth'(verdict_read[channel]);
      end
    end
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_assert_verdict
    // An open must not overwrite a verdict whose report has not passed yet
    a_verdict_entry_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_write[channel] |-> entries_held[channel] < HeldWidth'(NumEntries))
    else $error("hdq_pairveto: channel %0d opened while both verdicts await reports", channel);

    a_report_has_verdict :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_read[channel] |-> entries_held[channel] != '0)
    else $error("hdq_pairveto: report of channel %0d without a verdict", channel);

    // When the report reads the latest event's verdict, its window must have ended, unless
    // a forced apply sent it early. A close at MAX_DURATION is not exempt.
    a_verdict_final :
    assert property (@(posedge clk) disable iff (!rst_n)
        verdict_read_due[channel] && entries_held[channel] == HeldWidth'(1)
          |-> countdown[channel] == '0)
    else $error("hdq_pairveto: report of channel %0d before its veto window ended", channel);
  end
`endif

endmodule
