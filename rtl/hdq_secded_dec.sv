// SECDED decoder for hdq_secded_enc codes: corrects one flipped bit, flags two
module hdq_secded_dec #(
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

  // Only the Positions parameter calls this, so it never runs in simulation
  /* verilator coverage_off */
  function automatic logic [DATA_WIDTH-1:0][ParityWidth-1:0] data_positions();
    logic [DATA_WIDTH-1:0][ParityWidth-1:0] positions;
    int unsigned position;
    position = 3;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[index] = ParityWidth'(position);
      position++;
    end
    return positions;
  endfunction
  /* verilator coverage_on */

  localparam logic [DATA_WIDTH-1:0][ParityWidth-1:0] Positions = data_positions();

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
        syndrome ^= Positions[index];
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
      data[index] = stored[index] ^ (parity_error && syndrome == Positions[index]);
    end
  end

endmodule
