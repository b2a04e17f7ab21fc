// Credit counter of one budgeted packet source, filled on the LINK_BUDGET accumulator scheme.
// Every cycle the budget is added to an accumulator, and each time the sum reaches one window
// of cycles the counter gains a credit, up to its cap. A packet is paid whole in the cycle its
// first word is loaded, so a started packet never waits on the budget. The budget and the cap
// are taken between packets only.
module hdq_sched_credit #(
    parameter int unsigned             WIDTH        = 16,
    // Largest packet of the source, which the cap never drops below
    parameter int unsigned             MAX_WORDS    = 2,
    parameter logic        [WIDTH-1:0] BUDGET_RESET = '0,
    parameter logic        [WIDTH-1:0] BURST_RESET  = '0,
    parameter int unsigned             WINDOW       = 4500
) (
    input logic clk,
    input logic rst_n,

    input logic             settings_take,
    input logic [WIDTH-1:0] budget_setting,
    input logic [WIDTH-1:0] burst_setting,

    // Words of the packet waiting to start, and its start
    input  logic [WIDTH-1:0] need,
    input  logic             take,
    output logic             pay,

    output logic [WIDTH-1:0] credits,
    output logic [WIDTH-1:0] cap,
    output logic             gain
);

  localparam int unsigned AccumWidth = WIDTH + 1;
  localparam logic [AccumWidth-1:0] Window = AccumWidth'(WINDOW);
  localparam logic [WIDTH-1:0] Floor = WIDTH'(MAX_WORDS);
  localparam logic [WIDTH-1:0] CapReset = BURST_RESET < Floor ? Floor : BURST_RESET;

  logic [     WIDTH-1:0] budget;
  logic [     WIDTH-1:0] cap_setting;
  logic [     WIDTH-1:0] cap_taken;
  logic [AccumWidth-1:0] accumulator;
  logic [AccumWidth-1:0] accumulated;
  logic [     WIDTH-1:0] count;
  logic [     WIDTH-1:0] count_next;
  logic [     WIDTH-1:0] count_up;
  logic [     WIDTH-1:0] count_taken;
  logic [     WIDTH-1:0] count_taken_up;
  logic                  at_cap;
  logic                  over_cap;
  logic                  clamped;
  logic                  keep_cap;
  logic                  keep_count;
  logic                  keep_count_up;
  logic                  pay_cap;
  logic                  pay_count;
  logic                  pay_count_up;
  logic                  can_pay;
  logic                  can_pay_with_gain;

  // The cap never drops below the largest packet, so the counter can always pay a whole one
  assign cap_setting = burst_setting < Floor ? Floor : burst_setting;

  assign accumulated = accumulator + AccumWidth'(budget);

  // Every candidate is worked out from registers, and the gain and take only select.
  // A lowered cap can leave the count above it for a cycle, so the count is read as if
  // clamped, and a gain that arrives at the cap is lost even when a packet takes credits.
  assign count_up = count + WIDTH'(1);
  assign count_taken = count - need;
  assign count_taken_up = count - need + WIDTH'(1);
  assign cap_taken = cap - need;
  assign at_cap = count >= cap;
  assign over_cap = count > cap;

  // One-hot picks of the next count
  assign clamped = gain ? at_cap : over_cap;
  assign keep_cap = !take && clamped;
  assign keep_count = !take && !clamped && !gain;
  assign keep_count_up = !take && !clamped && gain;
  assign pay_cap = take && clamped;
  assign pay_count = take && !clamped && !gain;
  assign pay_count_up = take && !clamped && gain;

  // The take comes late from the stream's tready. The picks are masks rather than a choice,
  // so that synthesis cannot fold the take or the clamp into the operands of one shared sum,
  // which would put the whole carry chain behind the port.
  assign count_next = ({WIDTH{keep_cap}} & cap) | ({WIDTH{keep_count}} & count) |
      ({WIDTH{keep_count_up}} & count_up) | ({WIDTH{pay_cap}} & cap_taken) |
      ({WIDTH{pay_count}} & count_taken) | ({WIDTH{pay_count_up}} & count_taken_up);

  // A credit earned in one cycle can be spent from the next
  assign can_pay = count >= need;
  assign can_pay_with_gain = count >= need - WIDTH'(1);
  assign pay = can_pay || (gain && can_pay_with_gain);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      budget      <= BUDGET_RESET;
      cap         <= CapReset;
      accumulator <= '0;
      gain        <= 1'b0;
      count       <= '0;
    end else begin
      if (settings_take) begin
        budget <= budget_setting;
        cap    <= cap_setting;
      end
      gain <= accumulated >= Window;
      accumulator <= (accumulated >= Window) ? accumulated - Window : accumulated;
      count <= count_next;
    end
  end

  assign credits = count;

  // The checks run in simulation and in the proofs, which read the design for synthesis
`ifndef SYNTHESIS
  `define HDQ_CREDIT_CHECKS
`elsif FORMAL
  `define HDQ_CREDIT_CHECKS
`endif

`ifdef HDQ_CREDIT_CHECKS
  logic [WIDTH-1:0] held;
  assign held = over_cap ? cap : count;

  a_full_credit :
  assert property (@(posedge clk) disable iff (!rst_n)
      !take || 32'(held) + 32'(gain && !at_cap) >= 32'(need))
  else $error("hdq_sched_credit: packet of %0d words started with %0d credits", need, held);
  a_within_cap :
  assert property (@(posedge clk) disable iff (!rst_n) count_next <= cap)
  else $error("hdq_sched_credit: count above its cap");
  a_cap_whole_packet :
  assert property (@(posedge clk) disable iff (!rst_n) cap >= Floor)
  else $error("hdq_sched_credit: cap below the largest packet");
  // Control refuses a budget above one window, which keeps the accumulator below it
  a_budget_within_window :
  assert property (@(posedge clk) disable iff (!rst_n) AccumWidth'(budget) <= Window)
  else $error("hdq_sched_credit: budget %0d above one window", budget);
  a_accumulator_below_window :
  assert property (@(posedge clk) disable iff (!rst_n) accumulator < Window)
  else $error("hdq_sched_credit: accumulator at or past a window");
  // The clamped count moves by exactly the gain less the take, up to the cap
  a_count_moves :
  assert property (@(posedge clk) disable iff (!rst_n)
      count_next == cap || 32'(count_next) == 32'(held) + 32'(gain && !at_cap) -
      (take ? 32'(need) : 32'd0))
  else $error("hdq_sched_credit: count moved from %0d to %0d", count, count_next);
`endif
  `undef HDQ_CREDIT_CHECKS

endmodule
