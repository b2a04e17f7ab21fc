// Cover points of the FORCED flag by its cause and class, bound into every hdq_pulse.
// A close at MAX_DURATION and a report sent early by a forced apply carry the same
// flag on the stream.
module hdq_tb_cover_pulse
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic         report,
    input logic         forced,
    input logic         early,
    input event_class_e event_class
);

  logic by_duration;
  logic by_apply;

  assign by_duration = report && forced && !early;
  assign by_apply    = report && early;

  c_forced_duration_ultrawide :
  cover property (@(posedge clk) disable iff (!rst_n)
      by_duration && event_class == CLASS_ULTRAWIDE);

  c_forced_duration_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      by_duration && event_class == CLASS_SATURATED);

  c_forced_apply_normal :
  cover property (@(posedge clk) disable iff (!rst_n) by_apply && event_class == CLASS_NORMAL);

  c_forced_apply_ultrawide :
  cover property (@(posedge clk) disable iff (!rst_n) by_apply && event_class == CLASS_ULTRAWIDE);

  c_forced_apply_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) by_apply && event_class == CLASS_SATURATED);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_pulse hdq_tb_cover_pulse u_cover_pulse (
    .clk        (clk),
    .rst_n      (rst_n),
    .report     (trig.valid && trig.report),
    .forced     (trig.forced_close),
    .early      (trig.report_early),
    .event_class(p0_class)
);
`endif
