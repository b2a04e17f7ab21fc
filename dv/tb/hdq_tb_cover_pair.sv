// Cover points of the dual-gain pairing, bound into hdq_pair.
module hdq_tb_cover_pair
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PAIR_WINDOW_WIDTH-1:0] pair_window,
    input logic                         period_done,
    input logic [     NUM_CHANNELS-1:0] period_event,
    input logic [     NUM_CHANNELS-1:0] match_new,
    input logic [     NUM_CHANNELS-1:0] entering,
    input logic [     NUM_CHANNELS-1:0] decide_write,

    input hdq_report_t       [NUM_LANES-1:0] lane_report,
    input hdq_pair_verdict_t [NUM_LANES-1:0] pair_verdict,
    input logic              [NUM_LANES-1:0] report_first,
    input logic              [NUM_LANES-1:0] report_saturated,

    input hdq_pair_record_t [NUM_CHANNELS-1:0] record,
    input hdq_pair_view_t   [NUM_CHANNELS-1:0] view
);

  localparam logic [PAIR_AGE_WIDTH-1:0] AgeMax = PAIR_AGE_WIDTH'(PAIR_REACH);

  // Decisions and second reports
  logic high_first_high_kept;
  logic high_first_low_kept;
  logic low_first_low_kept;
  logic low_first_high_kept;
  logic second_absorbed;
  logic second_kept;
  logic second_forced;
  logic early_unmatched;
  logic [2**$bits(event_class_e)-1:0] absorbed_class;

  always_comb begin
    high_first_high_kept = 1'b0;
    high_first_low_kept  = 1'b0;
    low_first_low_kept   = 1'b0;
    low_first_high_kept  = 1'b0;
    second_absorbed      = 1'b0;
    second_kept          = 1'b0;
    second_forced        = 1'b0;
    early_unmatched      = 1'b0;
    absorbed_class       = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      hdq_event_t                     report_event;
      logic       [CHANNEL_WIDTH-1:0] channel;
      logic                           first;
      logic                           second;
      report_event = lane_report[lane].event_data;
      channel = report_event.channel;
      first = lane_report[lane].valid && report_first[lane];
      second = lane_report[lane].valid && record[channel].matched && !report_first[lane];

      // The first report is absorbed exactly when the other gain is kept
      high_first_high_kept |= first && !report_saturated[lane] && pair_verdict[lane].paired;
      high_first_low_kept |= first && report_saturated[lane] && pair_verdict[lane].absorb;
      low_first_low_kept |= first && report_saturated[lane] && pair_verdict[lane].paired;
      low_first_high_kept |= first && !report_saturated[lane] && pair_verdict[lane].absorb;
      second_absorbed |= second && pair_verdict[lane].absorb;
      second_kept |= second && pair_verdict[lane].paired;
      second_forced |= second && report_event.flags.forced_close;

      // Only a forced apply reports inside the pairing reach
      early_unmatched |= lane_report[lane].valid && !record[channel].matched
          && view[channel].in_pair && record[channel].age != AgeMax;

      if (lane_report[lane].valid && pair_verdict[lane].absorb) begin
        absorbed_class[report_event.event_class] = 1'b1;
      end
    end
  end

  // Opens at the window edge: q - q' equal to PAIR_WINDOW, and one sample past it
  logic matched_at_edge;
  logic unmatched_past_edge;

  always_comb begin
    matched_at_edge     = 1'b0;
    unmatched_past_edge = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      hdq_pair_record_t partner;
      logic         opened;
      partner = record[view[channel].partner];
      opened  = period_done && period_event[channel] && view[channel].in_pair;
      if (pair_window == '0) begin
        matched_at_edge |= opened && match_new[channel] && period_event[view[channel].partner];
      end else begin
        matched_at_edge |= opened && match_new[channel] && !period_event[view[channel].partner]
            && PAIR_WINDOW_WIDTH'(partner.age) == pair_window - 1'b1;
      end
      unmatched_past_edge |= opened && !match_new[channel] && partner.pending && !partner.matched
          && !entering[view[channel].partner] && PAIR_WINDOW_WIDTH'(partner.age) == pair_window;
    end
  end

  // A match still waiting for its second report when reset comes
  logic partner_due;

  always_comb begin
    partner_due = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      partner_due |= record[channel].pending && record[channel].decided;
    end
  end

  c_pair_high_first_high_kept :
  cover property (@(posedge clk) disable iff (!rst_n) high_first_high_kept);

  c_pair_high_first_low_kept :
  cover property (@(posedge clk) disable iff (!rst_n) high_first_low_kept);

  c_pair_low_first_low_kept :
  cover property (@(posedge clk) disable iff (!rst_n) low_first_low_kept);

  c_pair_low_first_high_kept :
  cover property (@(posedge clk) disable iff (!rst_n) low_first_high_kept);

  c_pair_second_absorbed :
  cover property (@(posedge clk) disable iff (!rst_n) second_absorbed);

  c_pair_second_kept :
  cover property (@(posedge clk) disable iff (!rst_n) second_kept);

  c_pair_tie_high_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(decide_write & entering) && high_first_high_kept);

  c_pair_tie_low_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(decide_write & entering) && high_first_low_kept);

  c_pair_second_report_forced :
  cover property (@(posedge clk) disable iff (!rst_n) second_forced);

  c_pair_reset_with_partner_due :
  cover property (@(posedge clk) rst_n && partner_due ##1 !rst_n);

  c_pair_matched_at_window_edge :
  cover property (@(posedge clk) disable iff (!rst_n) matched_at_edge);

  c_pair_unmatched_past_window_edge :
  cover property (@(posedge clk) disable iff (!rst_n) unmatched_past_edge);

  c_pair_early_report_unmatched :
  cover property (@(posedge clk) disable iff (!rst_n) early_unmatched);

  c_pair_absorbed_normal :
  cover property (@(posedge clk) disable iff (!rst_n) absorbed_class[CLASS_NORMAL]);

  c_pair_absorbed_ultrawide :
  cover property (@(posedge clk) disable iff (!rst_n) absorbed_class[CLASS_ULTRAWIDE]);

  c_pair_absorbed_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) absorbed_class[CLASS_SATURATED]);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_pair hdq_tb_cover_pair u_cover_pair (
    .clk             (clk),
    .rst_n           (rst_n),
    .pair_window     (cfg.sys.pair_window),
    .period_done     (period_done),
    .period_event    (period_event),
    .match_new       (match_new),
    .entering        (entering),
    .decide_write    (decide_write),
    .lane_report     (lane_report),
    .pair_verdict    (pair_verdict),
    .report_first    (report_first),
    .report_saturated(report_saturated),
    .record          (record),
    .view            (view_d)
);
`endif
