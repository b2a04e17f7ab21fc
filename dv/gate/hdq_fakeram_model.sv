// Behavioral model of an ASAP7 fake one-port macro, for gate-level simulation
//
// A read (ce_in high, we_in low) loads rd_out on the clock edge, and rd_out
// holds through writes and idle cycles. The macros have no write mask. An
// unknown control with ce_in possibly high spoils the read data, and on a
// possible write the whole array, since the word written cannot be known.
module hdq_fakeram_model #(
    parameter int unsigned WORDS = 2048,
    parameter int unsigned BITS = 39,
    localparam int unsigned AddrWidth = $clog2(WORDS)
) (
    input  logic                 clk,
    input  logic                 ce_in,
    input  logic                 we_in,
    input  logic [AddrWidth-1:0] addr_in,
    input  logic [     BITS-1:0] wd_in,
    output logic [     BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[WORDS];

  always_ff @(posedge clk) begin
    if ($isunknown(ce_in) || (ce_in && $isunknown({we_in, addr_in}))) begin
      rd_out <= 'x;
      if (we_in !== 1'b0) begin
        for (int unsigned word = 0; word < WORDS; word++) begin
          mem[word] <= 'x;
        end
      end
    end else if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

  a_addr_range :
  assert property (@(posedge clk) ce_in === 1'b1 |-> 32'(addr_in) < WORDS)
  else $error("%m: address %0d out of range", addr_in);

endmodule
