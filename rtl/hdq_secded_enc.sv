// SECDED encoder: extended Hamming code, stored as {overall parity, check bits, data}
module hdq_secded_enc
  import hdq_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned ParityWidth = $clog2(DATA_WIDTH + $clog2(DATA_WIDTH) + 2),
    localparam int unsigned CodeWidth   = DATA_WIDTH + ParityWidth + 1
) (
    input  logic [DATA_WIDTH-1:0] data,
    output logic [ CodeWidth-1:0] code
);

  logic [ParityWidth-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      if (data[index]) begin
        check ^= ParityWidth'(SECDED_POSITIONS[index]);
      end
    end
  end

  assign code = {^{check, data}, check, data};

`ifndef SYNTHESIS
  if (DATA_WIDTH > SECDED_MAX_DATA) begin : g_width_check
    $error(
        "hdq_secded_enc: %0d data bits, the position table has %0d", DATA_WIDTH, SECDED_MAX_DATA
    );
  end
`endif

endmodule
