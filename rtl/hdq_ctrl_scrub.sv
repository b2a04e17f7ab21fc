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
  a_one_correction_source :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(word_corrected))
  else $error("hdq_ctrl_scrub: corrections from more than one word in a cycle");
`endif

endmodule
