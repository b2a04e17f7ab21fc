// The RAM wrapper at the sizes the block uses: event data, links and delay lines
module tb;

  logic clk = 1'b0;
  int unsigned seed;
  int errors[3];
  logic [2:0] done;

  always #1 clk = ~clk;

  ram_check #(
      .DEPTH(4096),
      .WIDTH(72)
  ) u_data (
      .clk   (clk),
      .errors(errors[0]),
      .done  (done[0])
  );

  ram_check #(
      .DEPTH(4096),
      .WIDTH(18)
  ) u_link (
      .clk   (clk),
      .errors(errors[1]),
      .done  (done[1])
  );

  ram_check #(
      .DEPTH(256),
      .WIDTH(128)
  ) u_delay (
      .clk   (clk),
      .errors(errors[2]),
      .done  (done[2])
  );

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    process::self().srandom(seed);
    wait (&done);
    if (errors.sum() == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors.sum());
    $finish;
  end

endmodule
