// Cover points of admission, bound into hdq_sched_admit.
// Each lane's report in the decision cycle is sorted by the rule that admitted or
// dropped it. A drop with a free entry left after the earlier lanes' admissions is a
// drop by the share.
module hdq_tb_cover_admit
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       buffer_ready,
    input logic                       purge,
    input logic                       busy,
    input logic                       accepting,
    input int                         free_now,
    input logic       [NUM_LANES-1:0] in_valid,
    input hdq_event_t [NUM_LANES-1:0] in_event,
    input logic       [NUM_LANES-1:0] under_reserve,
    input logic       [NUM_LANES-1:0] random_drop,
    input logic       [NUM_LANES-1:0] admit
);

  typedef logic [2**$bits(event_class_e)-1:0] class_set_t;

  logic       into_reserve;
  logic       into_share;
  logic       random_dropped;
  logic       buffer_full;
  logic       share_full;
  logic       flushing;
  logic       rebuilding;
  class_set_t dropped_class;

  always_comb begin
    int taken;
    taken          = 0;
    into_reserve   = 1'b0;
    into_share     = 1'b0;
    random_dropped = 1'b0;
    buffer_full    = 1'b0;
    share_full     = 1'b0;
    flushing       = 1'b0;
    rebuilding     = 1'b0;
    dropped_class  = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      logic offered;
      offered = in_valid[lane] && accepting && !random_drop[lane];

      into_reserve |= admit[lane] && under_reserve[lane];
      into_share |= admit[lane] && !under_reserve[lane];
      random_dropped |= in_valid[lane] && accepting && random_drop[lane];
      buffer_full |= offered && !admit[lane] && free_now <= taken;
      share_full |= offered && !admit[lane] && free_now > taken;
      flushing |= in_valid[lane] && (purge || busy);
      rebuilding |= in_valid[lane] && !buffer_ready && !purge && !busy;
      if (in_valid[lane] && !admit[lane]) begin
        dropped_class[in_event[lane].event_class] = 1'b1;
      end

      if (admit[lane]) begin
        taken++;
      end
    end
  end

  c_admit_into_reserve :
  cover property (@(posedge clk) disable iff (!rst_n) into_reserve);

  c_admit_into_share :
  cover property (@(posedge clk) disable iff (!rst_n) into_share);

  c_drop_random :
  cover property (@(posedge clk) disable iff (!rst_n) random_dropped);

  c_drop_buffer_full :
  cover property (@(posedge clk) disable iff (!rst_n) buffer_full);

  c_drop_share_full :
  cover property (@(posedge clk) disable iff (!rst_n) share_full);

  c_drop_in_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flushing);

  c_drop_in_rebuild :
  cover property (@(posedge clk) disable iff (!rst_n) rebuilding);

  c_drop_normal :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_class[CLASS_NORMAL]);

  c_drop_ultrawide :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_class[CLASS_ULTRAWIDE]);

  c_drop_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) dropped_class[CLASS_SATURATED]);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_sched_admit hdq_tb_cover_admit u_cover_admit (
    .clk          (clk),
    .rst_n        (rst_n),
    .buffer_ready (buffer_ready),
    .purge        (purge),
    .busy         (busy),
    .accepting    (accepting),
    .free_now     (int'(free_now)),
    .in_valid     (in_valid),
    .in_event     (in_event),
    .under_reserve(under_reserve),
    .random_drop  (random_drop),
    .admit        (admit)
);
`endif
