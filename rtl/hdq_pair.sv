// Dual-gain pairing of the sixteen channels.
// Each channel keeps one record of its event that awaits its report. Once a sample
// period's opens are in, a new event of a paired channel is matched with its partner's
// new or still unmatched event, and both records take each other's channel number, so
// a later COMMIT never touches a live match. The first report of a match decides the
// gain as it enters the stage, from the high-gain channel's saturation at that report's
// own sample, and writes the outcome into its partner's record for the second report.
module hdq_pair
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t cfg,

    // Event opens of the sample period that qualified, in the cycle M(q) + 22, which
    // comes once a sample period whether the lanes are valid or not
    input logic                    period_done,
    input logic [NUM_CHANNELS-1:0] period_event,

    input hdq_ch_status_t [NUM_LANES-1:0] lane_status,
    input hdq_report_t    [NUM_LANES-1:0] lane_report,

    // Outcome of each lane's report in the cycle it enters
    output hdq_pair_verdict_t [NUM_LANES-1:0] pair_verdict
);

  localparam logic [PAIR_AGE_WIDTH-1:0] AgeMax = PAIR_AGE_WIDTH'(PAIR_REACH);
  // Saturation is kept for four samples of each channel, indexed by the sample
  localparam int unsigned HistoryDepth = 4;
  localparam int unsigned HistoryIndexWidth = $clog2(HistoryDepth);

  typedef logic [HistoryIndexWidth-1:0] history_index_t;

  // Pair settings as each channel sees them
  //
  // A legal set names a channel in one enabled pair at most, so the pairs are ORed
  // rather than chained by priority, which keeps this a short path.
  hdq_pair_view_t [NUM_CHANNELS-1:0] view_d;

  always_comb begin
    view_d = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      for (int pair = 0; pair < NUM_PAIRS; pair++) begin
        logic high_here;
        logic low_here;
        high_here = cfg.sys.pairs[pair].enable
            && cfg.sys.pairs[pair].hi_gain == CHANNEL_WIDTH'(channel);
        low_here = cfg.sys.pairs[pair].enable
            && cfg.sys.pairs[pair].lo_gain == CHANNEL_WIDTH'(channel);
        view_d[channel].in_pair |= high_here || low_here;
        view_d[channel].high_gain |= high_here;
        view_d[channel].partner |= (high_here ? cfg.sys.pairs[pair].lo_gain : '0)
            | (low_here ? cfg.sys.pairs[pair].hi_gain : '0);
      end
    end
  end

  // Saturation of each channel's event by sample
  //
  // An invalid sample holds the trigger state, so it repeats the last valid value.
  logic [NUM_CHANNELS-1:0][HistoryDepth-1:0] saturation;
  logic [NUM_CHANNELS-1:0]                   saturation_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      saturation      <= '0;
      saturation_held <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic           [CHANNEL_WIDTH-1:0] channel;
        history_index_t                     index;
        channel = {LANE_WIDTH'(lane), lane_status[lane].slot};
        index   = lane_status[lane].index[HistoryIndexWidth-1:0];
        if (lane_status[lane].valid) begin
          saturation[channel][index] <= lane_status[lane].event_saturated;
          saturation_held[channel]   <= lane_status[lane].event_saturated;
        end else begin
          saturation[channel][index] <= saturation_held[channel];
        end
      end
    end
  end

  // Sample index of each lane's report, from the lane's status of its report sample
  history_index_t [STATUS_TO_REPORT-1:0][NUM_LANES-1:0] index_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index_line <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        index_line[0][lane] <= lane_status[lane].index[HistoryIndexWidth-1:0];
      end
      for (int stage = 1; stage < STATUS_TO_REPORT; stage++) begin
        index_line[stage] <= index_line[stage-1];
      end
    end
  end

  // Reports entering the stage
  hdq_pair_record_t [NUM_CHANNELS-1:0] record;
  logic         [NUM_CHANNELS-1:0] entering;
  logic         [NUM_CHANNELS-1:0] decide_write;
  logic         [NUM_CHANNELS-1:0] decide_keep;
  logic         [   NUM_LANES-1:0] report_first;
  logic         [   NUM_LANES-1:0] report_saturated;

  always_comb begin
    entering     = '0;
    decide_write = '0;
    decide_keep  = '0;
    pair_verdict = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [CHANNEL_WIDTH-1:0] channel;
      logic [CHANNEL_WIDTH-1:0] high_channel;
      logic                     matched;
      logic                     high_gain;
      logic [CHANNEL_WIDTH-1:0] partner;
      logic                     keep;
      channel = {LANE_WIDTH'(lane), lane_report[lane].event_data.channel[SLOT_WIDTH-1:0]};
      matched = record[channel].matched;
      high_gain = record[channel].high_gain;
      partner = record[channel].partner;
      high_channel = high_gain ? channel : partner;
      report_saturated[lane] = saturation[high_channel][index_line[STATUS_TO_REPORT-1][lane]];
      report_first[lane] = matched && !record[channel].decided;

      // The high gain stays unless it saturated by the first report
      keep = report_first[lane] ? (high_gain != report_saturated[lane]) : record[channel].keep;

      if (lane_report[lane].valid) begin
        entering[channel] = 1'b1;
        if (matched) begin
          pair_verdict[lane] = '{absorb: !keep, paired: keep, gain_low: keep && !high_gain};
        end
        if (report_first[lane]) begin
          decide_write[partner] = 1'b1;
          decide_keep[partner]  = !keep;
        end
      end
    end
  end

  // Matches of the period, made in the cycle it is taken, so a report that enters in
  // that cycle or earlier (report point before q) finds no match
  logic [NUM_CHANNELS-1:0] eligible;
  logic [NUM_CHANNELS-1:0] match_new;
  logic [NUM_CHANNELS-1:0] match_old;

  always_comb begin
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      eligible[channel] = record[channel].pending && !record[channel].matched
          && !entering[channel]
          && PAIR_WINDOW_WIDTH'(record[channel].age) < cfg.sys.pair_window;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic [CHANNEL_WIDTH-1:0] partner;
      partner = view_d[channel].partner;
      match_new[channel] = period_done && period_event[channel] && view_d[channel].in_pair
          && (period_event[partner] || eligible[partner]);
      match_old[channel] = period_done && eligible[channel] && view_d[channel].in_pair
          && period_event[partner];
    end
  end

  // Records
  //
  // Every record ages in the cycle a period is taken, except the new ones, so at the
  // match of period n a record of period q has the age n - q - 1.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        hdq_pair_record_t next;
        next = record[channel];
        if (period_done && next.pending && next.age != AgeMax) begin
          next.age = next.age + 1'b1;
        end
        if (match_old[channel]) begin
          next.matched   = 1'b1;
          next.high_gain = view_d[channel].high_gain;
          next.partner   = view_d[channel].partner;
        end
        if (decide_write[channel]) begin
          next.decided = 1'b1;
          next.keep    = decide_keep[channel];
        end
        if (entering[channel]) begin
          next = '0;
        end
        if (period_done && period_event[channel]) begin
          next = '{
              pending: 1'b1,
              age: '0,
              matched: match_new[channel],
              high_gain: view_d[channel].high_gain,
              partner: view_d[channel].partner,
              decided: 1'b0,
              keep: 1'b0
          };
        end
        record[channel] <= next;
      end
    end
  end

  // Settings of the lanes, the veto and admission
  logic unused_settings;
  assign unused_settings = ^{cfg.ch, cfg.sys};

`ifndef SYNTHESIS
  // Lane timing the saturation lookup relies on
  logic [STATUS_TO_REPORT-1:0][NUM_LANES-1:0]                 status_valid_line;
  logic [STATUS_TO_REPORT-1:0][NUM_LANES-1:0][SLOT_WIDTH-1:0] status_slot_line;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_valid_line <= '0;
      status_slot_line  <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        status_valid_line[0][lane] <= lane_status[lane].valid;
        status_slot_line[0][lane]  <= lane_status[lane].slot;
      end
      for (int stage = 1; stage < STATUS_TO_REPORT; stage++) begin
        status_valid_line[stage] <= status_valid_line[stage-1];
        status_slot_line[stage]  <= status_slot_line[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert_lane
    logic [CHANNEL_WIDTH-1:0] channel;
    assign channel = lane_report[lane].event_data.channel;

    a_report_after_status :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid |-> status_valid_line[STATUS_TO_REPORT-1][lane]
          && status_slot_line[STATUS_TO_REPORT-1][lane] == channel[SLOT_WIDTH-1:0])
    else
      $error(
          "hdq_pair: report on lane %0d not %0d cycles after its status", lane, STATUS_TO_REPORT
      );

    a_report_has_record :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid |-> record[channel].pending)
    else $error("hdq_pair: report of channel %0d with no event recorded", channel);

    // Every partner within the window has been matched before the first report of a
    // pulse enters, since the report point lies at least PAIR_REACH samples after q. A
    // forced apply may report earlier.
    a_window_closed :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid && !lane_report[lane].early
          |-> record[channel].age == AgeMax)
    else $error("hdq_pair: report of channel %0d entered within the pairing window", channel);

    // The first high-gain report decides on its own class
    a_high_first_by_class :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid && report_first[lane] && record[channel].high_gain
          |-> report_saturated[lane]
            == (lane_report[lane].event_data.event_class == CLASS_SATURATED))
    else $error("hdq_pair: high-gain channel %0d saturation differs from its class", channel);
  end

  // Settings every committed set meets, as the PAIR write check ensures
  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_assert_view
    a_view_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        period_done && view_d[channel].in_pair |-> view_d[view_d[channel].partner].in_pair
          && view_d[view_d[channel].partner].partner == CHANNEL_WIDTH'(channel)
          && view_d[view_d[channel].partner].high_gain != view_d[channel].high_gain)
    else $error("hdq_pair: pair settings name channel %0d twice or with itself", channel);
  end

  // Match bookkeeping
  //
  // Each match gets a number when it forms. The first report of a match leaves its
  // outcome with the partner, and the second must have the other outcome, so a match
  // ends with exactly one kept and one absorbed report.
  localparam int unsigned MatchIdWidth = 8;

  logic [NUM_CHANNELS-1:0][MatchIdWidth-1:0] match_id;
  logic [MatchIdWidth-1:0]                   next_match_id;
  logic [NUM_CHANNELS-1:0]                   partner_done;
  logic [NUM_CHANNELS-1:0]                   partner_kept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      match_id      <= '0;
      next_match_id <= '0;
      partner_done  <= '0;
      partner_kept  <= '0;
    end else begin
      logic [MatchIdWidth-1:0] id;
      id = next_match_id;
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        logic [CHANNEL_WIDTH-1:0] partner;
        partner = view_d[channel].partner;
        // A match of two new events is numbered once, from its lower channel
        if (match_new[channel] && (!period_event[partner] || channel < 32'(partner))) begin
          match_id[channel] <= id;
          match_id[partner] <= id;
          id = id + 1'b1;
        end
      end
      next_match_id <= id;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        logic [CHANNEL_WIDTH-1:0] channel;
        channel = lane_report[lane].event_data.channel;
        if (lane_report[lane].valid && report_first[lane]) begin
          partner_done[record[channel].partner] <= 1'b1;
          partner_kept[record[channel].partner] <= pair_verdict[lane].paired;
        end
      end
      // A report of the partner in the same cycle ends the match at once
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (lane_report[lane].valid) begin
          partner_done[lane_report[lane].event_data.channel] <= 1'b0;
        end
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert_match
    logic [CHANNEL_WIDTH-1:0] channel;
    logic [CHANNEL_WIDTH-1:0] partner;
    logic                     matched_entry;
    logic                     partner_same_cycle;
    logic                     partner_paired;

    assign channel = lane_report[lane].event_data.channel;
    assign partner = record[channel].partner;
    assign matched_entry = lane_report[lane].valid && record[channel].matched;

    always_comb begin
      partner_same_cycle = 1'b0;
      partner_paired     = 1'b0;
      for (int other = 0; other < NUM_LANES; other++) begin
        if (other != lane && lane_report[other].valid
            && lane_report[other].event_data.channel == partner) begin
          partner_same_cycle = 1'b1;
          partner_paired     = pair_verdict[other].paired;
        end
      end
    end

    // The first report finds its partner still due and holding the same match
    a_first_partner_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        matched_entry && report_first[lane] |-> record[partner].pending
          && record[partner].matched && !record[partner].decided
          && record[partner].partner == channel
          && record[partner].high_gain != record[channel].high_gain
          && match_id[partner] == match_id[channel] && !partner_done[partner])
    else $error("hdq_pair: first report of channel %0d finds no partner due", channel);

    // The second report takes the other outcome than the first
    a_second_other_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        matched_entry && !report_first[lane] |-> partner_done[channel]
          && partner_kept[channel] != pair_verdict[lane].paired)
    else $error("hdq_pair: second report of channel %0d repeats the first outcome", channel);

    // Two reports of one match in one cycle keep one of them. A decided record's partner
    // may report a later event in the same cycle, so only undecided records count.
    a_same_cycle_one_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        matched_entry && report_first[lane] && partner_same_cycle
          |-> partner_paired != pair_verdict[lane].paired)
    else $error("hdq_pair: reports of one match in one cycle disagree");

    // An absorbed report has its kept partner passed on or still due
    a_absorbed_has_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        lane_report[lane].valid && pair_verdict[lane].absorb |-> report_first[lane]
          ? record[partner].pending : partner_kept[channel])
    else $error("hdq_pair: channel %0d absorbed without its kept partner", channel);
  end

  for (genvar channel = 0; channel < NUM_CHANNELS; channel++) begin : g_assert_record
    // A new event finds its channel's previous report gone, or entering in this cycle
    a_record_free :
    assert property (@(posedge clk) disable iff (!rst_n)
        period_done && period_event[channel] |-> !record[channel].pending || entering[channel])
    else $error("hdq_pair: channel %0d opened while its record is held", channel);

    // A decision lands only on a match still due
    a_decision_on_match :
    assert property (@(posedge clk) disable iff (!rst_n)
        decide_write[channel] |-> record[channel].pending && record[channel].matched
          && !record[channel].decided)
    else $error("hdq_pair: decision written to channel %0d outside a match", channel);

    // While undecided, both sides of a match hold each other
    a_match_symmetric :
    assert property (@(posedge clk) disable iff (!rst_n)
        record[channel].matched && !record[channel].decided
          |-> record[record[channel].partner].pending
            && record[record[channel].partner].matched
            && !record[record[channel].partner].decided
            && record[record[channel].partner].partner == CHANNEL_WIDTH'(channel))
    else $error("hdq_pair: match of channel %0d is one-sided", channel);
  end
`endif

endmodule
