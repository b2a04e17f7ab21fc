// Scrub order of a triplicated register set: one word place a cycle, every place in turn.
// Each place's word rewrites its copies with their vote when selected and reports whether
// they differed, and the correction comes out one cycle later.
module hdq_ctrl_scrub #(
    parameter int unsigned WORDS = 2
) (
    input logic clk,
    input logic rst_n,

    output logic [WORDS-1:0] select,
    input  logic [WORDS-1:0] word_corrected,
    output logic             corrected
);

  localparam int unsigned IndexWidth = $clog2(WORDS);

  logic [IndexWidth-1:0] index;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      select[word] = index == IndexWidth'(word);
    end
  end

  // An upset that takes the index past the last place wraps it at once
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      index     <= '0;
      corrected <= 1'b0;
    end else begin
      index     <= (index >= IndexWidth'(WORDS - 1)) ? '0 : index + 1'b1;
      corrected <= word_corrected != '0;
    end
  end

`ifndef SYNTHESIS
  // Places visited since the round began, followed apart from the index
  logic        [WORDS-1:0] visited;
  int unsigned             round_cycle;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visited     <= '0;
      round_cycle <= 0;
    end else if (round_cycle == WORDS - 1) begin
      visited     <= '0;
      round_cycle <= 0;
    end else begin
      visited     <= visited | select;
      round_cycle <= round_cycle + 1;
    end
  end

  a_one_place :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot(select))
  else $error("hdq_ctrl_scrub: %0d word places selected", $countones(select));

  a_place_once :
  assert property (@(posedge clk) disable iff (!rst_n) (select & visited) == '0)
  else $error("hdq_ctrl_scrub: a word place visited twice in one round");

  a_round_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      round_cycle == WORDS - 1 |-> (visited | select) == '1)
  else $error("hdq_ctrl_scrub: a word place missed in a round");
`endif

endmodule
