// Accesses in the last cycle of reset and the first cycle after it

task automatic test_apb_first_cycle_after_reset();
  logic [31:0] value;
  logic slverr;
  longint unsigned released;
  longint unsigned out_of_reset;

  bring_up();

  // The first edge that sees rst_n high is released, and the logic leaves
  // reset at the edge after it. Setup phases at edges released + 1 and
  // released + 2 (the first cycle after reset) are tried.
  for (int delay = 0; delay < 2; delay++) begin
    reset_dut(8, delay);
    released = last_reset_release;
    out_of_reset = released + 1;
    if (delay == 1) @(posedge clk);
    fork
      begin
        apb_write_status(IRQ_MASK, 32'h5a, 4'hf, 3'b000, slverr);
      end
      begin
        @(posedge clk);
        @(posedge clk);
        if (delay == 0 && apb_if.pready !== 1'b0)
          fail("PREADY high while the logic is still in reset");
      end
    join
    expect_flag("PSLVERR on the first write after reset", slverr, 1'b0);
    if (apb_setup_cycle != out_of_reset + delay) begin
      fail($sformatf("setup phase at edge %0d, meant for %0d", apb_setup_cycle, out_of_reset + delay
           ));
    end
    apb_read(IRQ_MASK, value);
    expect_count("IRQ_MASK written in the first cycle after reset", value, 32'h5a);
    apb_read(ID, value);
    expect_count("ID", value, ID_VALUE);
  end

  // a read as the very first access
  reset_dut(8, 0);
  apb_read_status(ID, 3'b000, value, slverr);
  expect_count("ID read first after reset", value, ID_VALUE);
  expect_flag("PSLVERR on the first read after reset", slverr, 1'b0);
  wait_status(StatusBufferReady, 1'b1, 6_000);
endtask
