// One-port synchronous RAM, behavioral model for simulation
module hdq_ram_sp #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic                 clk,
    input  logic                 ce,
    input  logic                 we,
    input  logic [AddrWidth-1:0] addr,
    input  logic [    WIDTH-1:0] wdata,
    output logic [    WIDTH-1:0] rdata
);

  logic [WIDTH-1:0] mem[DEPTH];

  // Read data stays until the next read, as the macros do
  always_ff @(posedge clk) begin
    if (ce) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

`ifndef SYNTHESIS
  a_addr_range :
  assert property (@(posedge clk) ce |-> 32'(addr) < DEPTH)
  else $error("hdq_ram_sp: address out of range");
  a_ctrl_known :
  assert property (@(posedge clk) !$isunknown(ce) && (ce -> !$isunknown({we, addr})))
  else $error("hdq_ram_sp: unknown control");
`endif

endmodule
