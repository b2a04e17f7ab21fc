// Recent runs of one record flag, so a record can ask whether any fell inside its window
module hdq_snap_flag #(
    parameter int unsigned WIDTH = 12,
    parameter int unsigned RUNS  = 2
) (
    input logic clk,
    input logic rst_n,

    // A position no mark has reached yet, for the age of a run
    input logic [WIDTH-1:0] now,

    // A marked span extends the latest run when it follows on from it
    input logic             mark,
    input logic [WIDTH-1:0] position,
    input logic [WIDTH-1:0] position_last,

    input  logic [WIDTH-1:0] low,
    input  logic [WIDTH-1:0] high,
    output logic             hit
);

  // Marks are registered first, so the position's own add and the run compares fall in
  // different cycles
  logic             mark_q;
  logic [WIDTH-1:0] position_q;
  logic [WIDTH-1:0] position_last_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mark_q          <= 1'b0;
      position_q      <= '0;
      position_last_q <= '0;
    end else begin
      mark_q          <= mark;
      position_q      <= position;
      position_last_q <= position_last;
    end
  end

  logic [RUNS-1:0]            run_valid;
  logic [RUNS-1:0][WIDTH-1:0] run_start;
  logic [RUNS-1:0][WIDTH-1:0] run_end;
  logic                       follows;
  logic [WIDTH-1:0]           step;

  assign step = position_q - run_end[0];
  assign follows = run_valid[0] && (step == '0 || step == WIDTH'(1));

  // A run half the count range old is dropped before its positions can wrap
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_valid <= '0;
      run_start <= '0;
      run_end   <= '0;
    end else begin
      for (int run = 0; run < RUNS; run++) begin
        logic [WIDTH-1:0] age;
        age = now - run_end[run];
        if (age[WIDTH-1]) begin
          run_valid[run] <= 1'b0;
        end
      end
      if (mark_q) begin
        if (follows) begin
          run_end[0] <= position_last_q;
        end else begin
          for (int run = RUNS - 1; run > 0; run--) begin
            run_valid[run] <= run_valid[run-1];
            run_start[run] <= run_start[run-1];
            run_end[run]   <= run_end[run-1];
          end
          run_valid[0] <= 1'b1;
          run_start[0] <= position_q;
          run_end[0]   <= position_last_q;
        end
      end
    end
  end

  always_comb begin
    hit = 1'b0;
    for (int run = 0; run < RUNS; run++) begin
      logic [WIDTH-1:0] after_low;
      logic [WIDTH-1:0] before_high;
      after_low   = run_end[run] - low;
      before_high = high - run_start[run];
      if (run_valid[run] && !after_low[WIDTH-1] && !before_high[WIDTH-1]) begin
        hit = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  a_runs_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      RUNS > 1 && run_valid[RUNS-1] |-> run_valid[0])
  else $error("hdq_snap_flag: an older run kept without the latest");
`endif

endmodule
