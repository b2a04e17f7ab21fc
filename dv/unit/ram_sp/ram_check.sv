// Drives one RAM wrapper with random reads and writes and checks its read
// data against a reference array
module ram_check #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 128,
    parameter int unsigned CYCLES = 20000,
    localparam int unsigned AddrWidth = $clog2(DEPTH)
) (
    input  logic clk,
    output int   errors,
    output logic done
);

  logic ce;
  logic we;
  logic [AddrWidth-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;
  logic [WIDTH-1:0] expected;
  logic known;
  logic [WIDTH-1:0] model[logic [AddrWidth-1:0]];

  hdq_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .ce   (ce),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

  // Addresses crowd around the ends and the middle, so that reads find
  // written words and cross the bank boundary of the tiled RAMs
  function automatic logic [AddrWidth-1:0] near_bank_edge();
    int unsigned corner = ($urandom % 3) * (DEPTH / 2);
    int unsigned offset = $urandom % 16;
    return AddrWidth'((corner + DEPTH - 8 + offset) % DEPTH);
  endfunction

  // Reference
  always @(posedge clk) begin
    if (known && rdata !== expected) begin
      errors <= errors + 1;
      $error("%m: read %h, expected %h", rdata, expected);
    end
    if (ce && we) begin
      model[addr] = wdata;
    end else if (ce) begin
      known <= model.exists(addr);
      if (model.exists(addr)) begin
        expected <= model[addr];
      end
    end
  end

  // Stimulus
  initial begin
    errors = 0;
    known = 1'b0;
    done = 1'b0;
    ce = 1'b0;
    @(negedge clk);
    repeat (CYCLES) begin
      ce = ($urandom % 4) != 0;
      we = ($urandom % 2) != 0;
      addr = near_bank_edge();
      wdata = WIDTH'({$urandom, $urandom, $urandom, $urandom});
      @(negedge clk);
    end
    ce = 1'b0;
    repeat (2) @(negedge clk);
    done = 1'b1;
  end

endmodule
