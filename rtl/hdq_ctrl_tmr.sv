// One configuration word in three copies, read through a bitwise majority.
// A load writes every copy. A scrub rewrites every copy with the vote and reports a
// correction when the copies differed. A load in the same cycle wins and the scrub then
// reports nothing. Bits outside MASK are never stored.
module hdq_ctrl_tmr #(
    parameter int unsigned             WIDTH       = 32,
    // Spelled out in full, because Verilator confuses an override of 1 with the
    // unsized '1 and then stores every bit of that word
    parameter logic        [WIDTH-1:0] MASK        = {WIDTH{1'b1}},
    parameter logic        [WIDTH-1:0] RESET_VALUE = '0
) (
    input logic clk,
    input logic rst_n,

    input  logic             load,
    input  logic [WIDTH-1:0] load_value,
    input  logic             scrub,
    output logic [WIDTH-1:0] value,
    output logic             corrected
);

  localparam int unsigned Copies = 3;

  logic [WIDTH-1:0] copies  [Copies];
  logic [WIDTH-1:0] vote;
  logic             differs;

  assign vote = ((copies[0] & copies[1]) | (copies[0] & copies[2]) | (copies[1] & copies[2])) &
      MASK;
  assign differs = (((copies[0] ^ copies[1]) | (copies[0] ^ copies[2])) & MASK) != '0;

  assign value = vote;
  assign corrected = scrub && !load && differs;

  // The copies are equal from reset on, so synthesis would join them into one register
  // without the keep. Copies that nothing reads still go.
  (* keep *)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int copy = 0; copy < Copies; copy++) begin
        copies[copy] <= RESET_VALUE & MASK;
      end
    end else if (load) begin
      for (int copy = 0; copy < Copies; copy++) begin
        copies[copy] <= load_value & MASK;
      end
    end else if (scrub) begin
      for (int copy = 0; copy < Copies; copy++) begin
        copies[copy] <= vote;
      end
    end
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_n) load |=> value == $past(load_value & MASK))
  else $error("hdq_ctrl_tmr: load not taken by the vote");

  assert property (@(posedge clk) disable iff (!rst_n) scrub && !load |=> $stable(value))
  else $error("hdq_ctrl_tmr: scrub changed the voted value");

  // A correction is counted for a scrub that no load overrides, when some stored bit is
  // not the same in all three copies
  logic copies_disagree;

  always_comb begin
    copies_disagree = 1'b0;
    for (int position = 0; position < WIDTH; position++) begin
      if (MASK[position] && (copies[1][position] != copies[0][position] ||
                             copies[2][position] != copies[0][position])) begin
        copies_disagree = 1'b1;
      end
    end
  end

  a_correction_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrected == (scrub && !load && copies_disagree))
  else $error("hdq_ctrl_tmr: correction flag disagrees with the scrub, load and copies");
`endif

endmodule
