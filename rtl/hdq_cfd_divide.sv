// Restoring division for the crossing interpolation, one quotient bit a stage.
// It takes an operand pair every cycle and returns floor(2^STEPS * numerator /
// denominator) STEPS cycles later, with the tag that came in beside the pair.
// The quotient is defined only for numerator < denominator.
module hdq_cfd_divide #(
    parameter int unsigned WIDTH = 23,
    parameter int unsigned STEPS = 4,
    parameter type tag_t = logic
) (
    input logic clk,
    input logic rst_n,

    input tag_t             in_tag,
    input logic [WIDTH-1:0] numerator,
    input logic [WIDTH-1:0] denominator,

    output tag_t             out_tag,
    output logic [STEPS-1:0] quotient
);

  // Inputs of each step
  logic [WIDTH-1:0] remainder[STEPS];
  logic [WIDTH-1:0] divisor  [STEPS];
  logic [STEPS-1:0] partial  [STEPS];
  tag_t             step_tag [STEPS];

  assign remainder[0] = numerator;
  assign divisor[0]   = denominator;
  assign partial[0]   = '0;
  assign step_tag[0]  = in_tag;

  for (genvar step = 0; step < STEPS; step++) begin : g_step
    logic [  WIDTH:0] shifted;
    logic [WIDTH+1:0] difference;
    logic             fits;
    logic [WIDTH-1:0] kept;
    logic [STEPS-1:0] bits;

    // The remainder stays below the divisor, so twice it fits in WIDTH + 1 bits
    assign shifted    = {remainder[step], 1'b0};
    assign difference = {1'b0, shifted} - {2'b00, divisor[step]};
    assign fits       = !difference[WIDTH+1];
    assign kept       = fits ? difference[WIDTH-1:0] : shifted[WIDTH-1:0];
    assign bits       = {partial[step][STEPS-2:0], fits};

    if (step < STEPS - 1) begin : g_next
      always_ff @(posedge clk) begin
        remainder[step+1] <= kept;
        divisor[step+1]   <= divisor[step];
        partial[step+1]   <= bits;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          step_tag[step+1] <= '0;
        end else begin
          step_tag[step+1] <= step_tag[step];
        end
      end
    end else begin : g_last
      always_ff @(posedge clk) begin
        quotient <= bits;
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          out_tag <= '0;
        end else begin
          out_tag <= step_tag[step];
        end
      end

      // The last remainder and the top bit of the shifted one are not needed
      logic unused_last;
      assign unused_last = ^{kept, shifted[WIDTH]};
    end
  end

  // Assertions
`ifndef SYNTHESIS
  // q * d <= 2^STEPS * n < (q + 1) * d, checked by products rather than a division
  localparam int unsigned ProductWidth = WIDTH + STEPS + 1;

  logic [WIDTH-1:0] numerator_last  [STEPS];
  logic [WIDTH-1:0] denominator_last[STEPS];
  logic [STEPS-1:0] ordered_last;

  always_ff @(posedge clk) begin
    numerator_last[0]   <= numerator;
    denominator_last[0] <= denominator;
    ordered_last[0]     <= numerator < denominator;
    for (int step = 1; step < STEPS; step++) begin
      numerator_last[step]   <= numerator_last[step-1];
      denominator_last[step] <= denominator_last[step-1];
      ordered_last[step]     <= ordered_last[step-1];
    end
  end

  logic [ProductWidth-1:0] scaled;
  logic [ProductWidth-1:0] lower;
  logic [ProductWidth-1:0] upper;

  assign scaled = ProductWidth'(numerator_last[STEPS-1]) << STEPS;
  assign lower  = ProductWidth'(quotient) * ProductWidth'(denominator_last[STEPS-1]);
  assign upper  = lower + ProductWidth'(denominator_last[STEPS-1]);

  a_quotient :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n, STEPS
  ) && ordered_last[STEPS-1] |-> lower <= scaled && scaled < upper)
  else $error("hdq_cfd_divide: quotient %0d is not the floor of the scaled ratio", quotient);

  if (STEPS < 2) begin : g_steps_check
    $error("hdq_cfd_divide: at least two steps are needed");
  end
`endif

endmodule
