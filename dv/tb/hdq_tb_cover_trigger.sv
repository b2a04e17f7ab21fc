// Cover points of the PILED_UP flag by its cause, bound into every hdq_trigger.
// The stream shows one flag for a rising crossing before the open and one after it.
module hdq_tb_cover_trigger (
    input logic clk,
    input logic rst_n,

    input logic report,
    input logic before_open,
    input logic after_open
);

  c_piled_up_before_open :
  cover property (@(posedge clk) disable iff (!rst_n) report && before_open && !after_open);

  c_piled_up_after_open :
  cover property (@(posedge clk) disable iff (!rst_n) report && after_open && !before_open);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_trigger hdq_tb_cover_trigger u_cover_trigger (
    .clk        (clk),
    .rst_n      (rst_n),
    .report     (s2_q.valid && s2_q.report),
    .before_open(s2_q.state.prior_pileup),
    .after_open (s2_q.state.post_pileup || s2_q.post_hit)
);
`endif
