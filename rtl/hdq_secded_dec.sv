// SECDED decoder for hdq_secded_enc codes: corrects one flipped bit, flags two
module hdq_secded_dec
  import hdq_pkg::*;
#(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned ParityWidth = $clog2(DATA_WIDTH + $clog2(DATA_WIDTH) + 2),
    localparam int unsigned CodeWidth   = DATA_WIDTH + ParityWidth + 1
) (
    input  logic [ CodeWidth-1:0] code,
    output logic [DATA_WIDTH-1:0] data,
    output logic                  single_error,
    output logic                  double_error
);

  localparam int unsigned LastPosition = DATA_WIDTH + ParityWidth;

  logic [DATA_WIDTH-1:0] stored;
  logic [ParityWidth-1:0] syndrome;
  logic parity_error;
  logic in_range;

  assign stored = code[DATA_WIDTH-1:0];

  // Syndrome is the position of a single flipped bit
  always_comb begin
    syndrome = code[DATA_WIDTH+:ParityWidth];
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      if (stored[index]) begin
        syndrome ^= ParityWidth'(SECDED_POSITIONS[index]);
      end
    end
  end

  assign parity_error = ^code;
  assign in_range = 32'(syndrome) <= LastPosition;

  // A syndrome of zero with bad parity is the overall parity bit itself
  assign single_error = parity_error && in_range;
  assign double_error = (!parity_error && syndrome != '0) || (parity_error && !in_range);

  always_comb begin
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      data[index] = stored[index] ^
          (parity_error && syndrome == ParityWidth'(SECDED_POSITIONS[index]));
    end
  end

`ifndef SYNTHESIS
  if (DATA_WIDTH > SECDED_MAX_DATA) begin : g_width_check
    $error(
        "hdq_secded_dec: %0d data bits, the position table has %0d", DATA_WIDTH, SECDED_MAX_DATA
    );
  end
`endif

endmodule
