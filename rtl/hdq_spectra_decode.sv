// Spectrum bank read pipeline: read, raw code, SECDED decode, one step a cycle.
// The accumulation and the readout both run their bank reads through it. An access goes in
// in the cycle its read reaches the RAM, and the caller picks the bank's output from the
// read stage's tag. An access that reads no bank word travels with its tag and no flags.
module hdq_spectra_decode
  import hdq_pkg::*;
#(
    parameter type tag_t = logic
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic in_word,
    input tag_t in_tag,

    // Stage whose bank word is on rdata
    output logic                       read_valid,
    output tag_t                       read_tag,
    input  logic [SPEC_CODE_WIDTH-1:0] rdata,

    output logic code_valid,
    output tag_t code_tag,

    output logic                        out_valid,
    output tag_t                        out_tag,
    output logic [SPEC_COUNT_WIDTH-1:0] out_count,
    output logic                        out_single,
    output logic                        out_double
);

  logic                        read_word;
  logic                        code_word;
  logic [ SPEC_CODE_WIDTH-1:0] code_raw;
  logic [SPEC_COUNT_WIDTH-1:0] corrected;
  logic                        single_error;
  logic                        double_error;

  hdq_secded_dec #(
      .DATA_WIDTH(SPEC_COUNT_WIDTH)
  ) u_dec (
      .code        (code_raw),
      .data        (corrected),
      .single_error(single_error),
      .double_error(double_error)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid <= 1'b0;
      read_word  <= 1'b0;
      read_tag   <= '0;
      code_valid <= 1'b0;
      code_word  <= 1'b0;
      code_tag   <= '0;
      code_raw   <= '0;
      out_valid  <= 1'b0;
      out_tag    <= '0;
      out_count  <= '0;
      out_single <= 1'b0;
      out_double <= 1'b0;
    end else begin
      read_valid <= in_valid;
      read_word  <= in_valid && in_word;
      read_tag   <= in_tag;

      code_valid <= read_valid;
      code_word  <= read_word;
      code_tag   <= read_tag;
      if (read_word) begin
        code_raw <= rdata;
      end

      out_valid  <= code_valid;
      out_tag    <= code_tag;
      out_count  <= corrected;
      out_single <= code_word && single_error;
      out_double <= code_word && double_error;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_read_valid :
  assert property (@(posedge clk) disable iff (!rst_n) read_word |-> read_valid)
  else $error("hdq_spectra_decode: bank read without its access");

  a_flags_one :
  assert property (@(posedge clk) disable iff (!rst_n) !(out_single && out_double))
  else $error("hdq_spectra_decode: a word both corrected and uncorrectable");

`endif

endmodule
