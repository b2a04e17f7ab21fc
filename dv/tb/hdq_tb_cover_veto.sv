// Cover points of the anticoincidence veto, bound into hdq_pairveto.
// A verdict is set either when its event opens, from a CPD open before it, or by a CPD
// open during the event's countdown. Reports that the veto discards never reach the
// stream, so their classes are covered here.
module hdq_tb_cover_veto
  import hdq_pkg::*;
#(
    localparam int unsigned SinceWidth = 11,
    localparam int unsigned CountdownWidth = 10
) (
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t cfg,

    // Verdict updates
    input logic                                        min_done,
    input logic [NUM_CHANNELS-1:0]                     min_event,
    input logic [  SinceWidth-1:0]                     min_since,
    input logic                                        min_cpd_open,
    input logic [NUM_CHANNELS-1:0][CountdownWidth-1:0] countdown,
    input logic [NUM_CHANNELS-1:0]                     countdown_stop,
    input logic [NUM_CHANNELS-1:0]                     stop_after_next,

    // Reports leaving the delay
    input logic              [   NUM_LANES-1:0]      report_valid,
    input hdq_event_t        [   NUM_LANES-1:0]      report_event,
    input hdq_pair_verdict_t [   NUM_LANES-1:0]      report_pair,
    input logic              [NUM_CHANNELS-1:0][1:0] verdict,
    input logic              [NUM_CHANNELS-1:0]      report_entry
);

  typedef logic [2**$bits(event_class_e)-1:0] class_set_t;

  logic       before_open;
  logic       during_countdown;
  logic       discarded_paired;
  class_set_t discarded_class;

  always_comb begin
    before_open      = 1'b0;
    during_countdown = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      logic detector;
      detector = !cfg.sys.cpd_mask[channel];
      before_open |= min_done && detector && min_event[channel]
          && SinceWidth'(cfg.ch[channel].veto_window) >= min_since;
      during_countdown |= min_done && detector && !min_event[channel]
          && !(countdown_stop[channel] && !stop_after_next[channel])
          && countdown[channel] != '0 && min_cpd_open;
    end
  end

  always_comb begin
    discarded_paired = 1'b0;
    discarded_class  = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic [CHANNEL_WIDTH-1:0] channel;
      logic                     discarded;
      channel = report_event[lane].channel;
      discarded = report_valid[lane] && !report_pair[lane].absorb
          && verdict[channel][report_entry[channel]] && !cfg.sys.cpd_mask[channel]
          && cfg.sys.veto_discard;
      discarded_paired |= discarded && report_pair[lane].paired;
      if (discarded) begin
        discarded_class[report_event[lane].event_class] = 1'b1;
      end
    end
  end

  c_veto_cpd_before_open :
  cover property (@(posedge clk) disable iff (!rst_n) before_open);

  c_veto_cpd_during_countdown :
  cover property (@(posedge clk) disable iff (!rst_n) during_countdown);

  c_veto_discard_paired :
  cover property (@(posedge clk) disable iff (!rst_n) discarded_paired);

  c_veto_discard_normal :
  cover property (@(posedge clk) disable iff (!rst_n) discarded_class[CLASS_NORMAL]);

  c_veto_discard_ultrawide :
  cover property (@(posedge clk) disable iff (!rst_n) discarded_class[CLASS_ULTRAWIDE]);

  c_veto_discard_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) discarded_class[CLASS_SATURATED]);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_pairveto hdq_tb_cover_veto u_cover_veto (
    .clk            (clk),
    .rst_n          (rst_n),
    .cfg            (cfg),
    .min_done       (min_done),
    .min_event      (min_event),
    .min_since      (min_since),
    .min_cpd_open   (min_cpd_open),
    .countdown      (countdown),
    .countdown_stop (countdown_stop),
    .stop_after_next(stop_after_next),
    .report_valid   (delay_valid[REPORT_DELAY]),
    .report_event   (delay_event[REPORT_DELAY]),
    .report_pair    (delay_pair[REPORT_DELAY]),
    .verdict        (verdict),
    .report_entry   (report_entry)
);
`endif
