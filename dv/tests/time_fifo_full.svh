// More time packets than the FIFO holds while the sink is stalled

localparam int TimePulses = 40;

task automatic test_time_fifo_full();
  int pps[$];
  logic [31:0] counts;
  logic [31:0] irq_status;
  int drops;

  bring_up();
  wait_sample(1500);
  sink_never_ready();
  for (int index = 0; index < TimePulses; index++) begin
    pps_pulse(4);
    wait_cycles(12);
  end
  wait_cycles(200);

  apb_read(ERROR_COUNTS, counts);
  apb_read(IRQ_STATUS, irq_status);
  drops = int'(counts[23:16]);
  expect_flag("IRQ_STATUS.TIME_FIFO_DROP", irq_status[IrqTimeFifoDrop], 1'b1);
  if (drops < TimePulses - 34 || drops > TimePulses - 32) begin
    fail($sformatf("%0d time packets dropped with a 32-packet FIFO and %0d sent", drops, TimePulses
         ));
  end

  sink_always_ready();
  wait_stream_idle(64, 20_000);
  packets_of_type(PACKET_PPS, pps);
  expect_count("PPS packets delivered plus dropped", pps.size() + drops, TimePulses);
endtask
