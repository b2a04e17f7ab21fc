// Reset with events open, on their way to admission, queued and held on the stream

task automatic test_reset_loses_events();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] value;
  logic slverr;
  longint unsigned packets_at_reset;
  longint resident_total;

  bring_up();

  // settings away from their reset values, so that the reset shows
  set_all_thresholds(40, 64);
  apb_write(NORMAL_DEADTIME, 400);
  apb_write(LINK_BUDGET, 4000);
  apb_write(CH_TRIM(3), 32'h10);
  apb_write(IRQ_MASK, 32'hff);
  apb_write(TIME_LOAD_HI, 32'h12_3456);
  apb_write(TIME_LOAD_LO, 32'h65_4321);
  commit_and_wait();
  sink_never_ready();
  start_acquisition();

  wait_sample(param("reset_at") - 150);
  resident_total = 0;
  for (int channel = 0; channel < 8; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    resident_total += resident;
  end
  if (resident_total < 4)
    fail($sformatf("only %0d events queued before the reset", resident_total));
  wait_sample(param("reset_at"));
  if (tvalid !== 1'b1) fail("no packet is held on the stream at the reset");
  packets_at_reset = u_sink.packets;

  // a STATUS read set up in the first cycle after the reset ends
  reset_dut(8, 0);
  apb_read_status(STATUS, 3'b000, value, slverr);
  expect_flag("PSLVERR on the first read after reset", slverr, 1'b0);
  if (apb_setup_cycle != last_reset_release + 1) begin
    fail($sformatf("setup phase at edge %0d, meant for %0d", apb_setup_cycle, last_reset_release + 1
         ));
  end
  expect_count("STATUS STOPPED, BUFFER_READY, FLUSH_BUSY and COMMIT_BUSY after reset",
               value[StatusCommitBusy:StatusStopped], 0);
  sink_always_ready();

  // registers and counters at their reset values
  expect_read(CTRL, 32'h0);
  expect_read(COMMIT_PENDING, 32'h0);
  expect_read(IRQ_STATUS, 32'h0);
  expect_read(IRQ_MASK, 32'h0);
  expect_read(TIME_LOAD_HI, 32'h0);
  expect_read(TIME_LOAD_LO, 32'h0);
  expect_read(PPS_PERIOD, 32'h0);
  expect_read(ERROR_COUNTS, 32'h0);
  for (addr_t addr = 12'h080; addr <= 12'h0C0; addr += 4) expect_read(addr, reset_value(addr));
  for (int channel = 0; channel < NumChannels; channel++) begin
    expect_read(CH_THR(channel), thr(40, 64));
    expect_read(CH_TRIM(channel), 32'h0);
    for (int index = 0; index < CountersPerChannel - 1; index++) begin
      expect_read(counter(channel, index), 32'h0);
    end
  end
  wait_status(StatusLocked, 1'b1, 2_000);
  wait_status(StatusBufferReady, 1'b1, 6_000);
  expect_count("packets since the reset, before any new event", u_sink.packets, packets_at_reset);

  // traffic after the reset, checked against the model
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
  sink_random(70);
  wait_sample(param("after"));
  expect_count("packets since the reset, before the new pulses", u_sink.packets, packets_at_reset);
  wait_sample(param("after") + 4000);
  read_all_groups();
  wait_sample(param("end") - 500);
  stop_acquisition();
  if (u_sink.packets < packets_at_reset + 20) begin
    fail($sformatf("only %0d packets after the reset", u_sink.packets - packets_at_reset));
  end
endtask
