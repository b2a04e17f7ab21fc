// SECDED encoder: extended Hamming code, stored as {overall parity, check bits, data}
module hdq_secded_enc #(
    parameter  int unsigned DATA_WIDTH  = 64,
    localparam int unsigned ParityWidth = $clog2(DATA_WIDTH + $clog2(DATA_WIDTH) + 2),
    localparam int unsigned CodeWidth   = DATA_WIDTH + ParityWidth + 1
) (
    input  logic [DATA_WIDTH-1:0] data,
    output logic [ CodeWidth-1:0] code
);

  // Hamming position of every data bit, skipping the powers of two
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

  logic [ParityWidth-1:0] check;

  always_comb begin
    check = '0;
    for (int unsigned index = 0; index < DATA_WIDTH; index++) begin
      if (data[index]) begin
        check ^= Positions[index];
      end
    end
  end

  assign code = {^{check, data}, check, data};

endmodule
