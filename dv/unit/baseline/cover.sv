// Cover points of the baseline unit test, bound into hdq_baseline. The testbench reads
// the counts at the end of the run and fails when one of them is zero.
module hdq_tb_cover_baseline
  import hdq_pkg::*;
#(
    localparam int unsigned ShiftWidth = 3,
    localparam int unsigned FirstShift = 3,
    localparam int unsigned LastShift  = 6
) (
    input logic clk,
    input logic rst_n,

    // Restarts, and the block each channel has open
    input logic [NUM_SLOTS-1:0] restart,
    input logic [NUM_SLOTS-1:0] block_open,

    // Forced closes on the gate stream
    input logic                  reacquire,
    input logic [SLOT_WIDTH-1:0] reacquire_slot,

    // Level stage
    input logic                  level_valid,
    input logic [SLOT_WIDTH-1:0] level_slot,
    input logic [ShiftWidth-1:0] level_shift,
    input logic                  accept,
    input logic                  filling,
    input logic                  completes,
    input logic                  recovery,
    input logic                  step_limited
);

  int unsigned                 filled        [FirstShift:LastShift];
  int unsigned                 straddled;
  int unsigned                 slewed;
  int unsigned                 refilled;
  logic        [NUM_SLOTS-1:0] reacquired;

  logic                        window_filled;
  logic                        slew_step;
  logic                        refill;

  assign window_filled = level_valid && accept && filling && completes;
  assign slew_step = level_valid && accept && !filling && recovery && step_limited;
  assign refill = window_filled && reacquired[level_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int shift = FirstShift; shift <= LastShift; shift++) begin
        filled[shift] <= 0;
      end
      straddled  <= 0;
      slewed     <= 0;
      refilled   <= 0;
      reacquired <= '0;
    end else begin
      if (window_filled && 32'(level_shift) >= FirstShift && 32'(level_shift) <= LastShift) begin
        filled[level_shift] <= filled[level_shift] + 1;
      end
      if ((restart & block_open) != '0) begin
        straddled <= straddled + 1;
      end
      if (slew_step) begin
        slewed <= slewed + 1;
      end
      if (refill) begin
        refilled <= refilled + 1;
      end

      // A forced close in the same cycle as a fill waits for the next fill
      if (window_filled) begin
        reacquired[level_slot] <= 1'b0;
      end
      if (reacquire) begin
        reacquired[reacquire_slot] <= 1'b1;
      end
    end
  end

  c_window_filled_b3 :
  cover property (@(posedge clk) disable iff (!rst_n) window_filled && level_shift == 3'd3);
  c_window_filled_b4 :
  cover property (@(posedge clk) disable iff (!rst_n) window_filled && level_shift == 3'd4);
  c_window_filled_b5 :
  cover property (@(posedge clk) disable iff (!rst_n) window_filled && level_shift == 3'd5);
  c_window_filled_b6 :
  cover property (@(posedge clk) disable iff (!rst_n) window_filled && level_shift == 3'd6);
  c_restart_straddles_block :
  cover property (@(posedge clk) disable iff (!rst_n) (restart & block_open) != '0);
  c_slew_limited_step :
  cover property (@(posedge clk) disable iff (!rst_n) slew_step);
  c_refill_after_reacquire :
  cover property (@(posedge clk) disable iff (!rst_n) refill);

endmodule

bind hdq_baseline hdq_tb_cover_baseline u_cover_baseline (
    .clk(clk),
    .rst_n(rst_n),
    .restart(ch_restart),
    .block_open({
      records[3][current_record[3]].live && !records[3][current_record[3]].complete,
      records[2][current_record[2]].live && !records[2][current_record[2]].complete,
      records[1][current_record[1]].live && !records[1][current_record[1]].complete,
      records[0][current_record[0]].live && !records[0][current_record[0]].complete
    }),
    .reacquire(gate.valid && gate.reacquire),
    .reacquire_slot(gate.slot),
    .level_valid(op[StageLevel].valid),
    .level_slot(op[StageLevel].slot),
    .level_shift(op[StageLevel].shift),
    .accept(op[StageLevel].accept),
    .filling(op[StageLevel].filling),
    .completes(op[StageLevel].completes),
    .recovery(recovery[op[StageLevel].slot]),
    .step_limited(op[StageLevel].step_over || op[StageLevel].step_under)
);
