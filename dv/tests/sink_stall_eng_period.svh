// The sink stalls for longer than a whole engineering period

task automatic test_sink_stall_eng_period();
  int eng[$];
  logic [31:0] counts;
  logic [31:0] irq_status;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();
  start_acquisition();

  // The stall covers the ticks at 1, 2 and 3 ms. An event packet is already
  // held on the stream when the first tick comes (events arrive at 80 kHz),
  // so that request waits behind it and the ticks at 2 and 3 ms are merged.
  wait_sample(FirstTrafficSample + SamplesPerMs / 2);
  sink_never_ready();
  wait_sample(FirstTrafficSample + 3 * SamplesPerMs + SamplesPerMs / 2);
  apb_read(ERROR_COUNTS, counts);
  apb_read(IRQ_STATUS, irq_status);
  expect_count("ERROR_COUNTS.ENG_MERGED", counts[31:24], 2);
  expect_flag("IRQ_STATUS.ENG_MERGED", irq_status[IrqEngMerged], 1'b1);
  sink_always_ready();
  wait_sample(param("end") - 200);
  stop_acquisition();
  wait_stream_idle(256, 200_000);

  // engineering SENT values are checked against the stream as they arrive
  packets_of_type(PACKET_ENG, eng);
  if (eng.size() < 3) begin
    fail($sformatf("%0d engineering packets in 5 ms at a 1 ms period, one tick merged", eng.size()
         ));
  end
endtask
