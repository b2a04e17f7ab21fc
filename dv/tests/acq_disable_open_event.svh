// ACQ_EN cleared while channel 10 has an event open and other channels have events queued

task automatic test_acq_disable_open_event();
  localparam longint StoppedDelay = 64;
  // STOPPED may lag its condition by the counter pipeline and the read
  localparam longint StoppedSlack = 32;
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] status;
  event_t found[$];
  longint resident_total;
  longint unsigned clear_cycle;
  longint unsigned latch_cycle;
  longint unsigned last_clear_latch;
  longint unsigned last_event;
  bit stopped;

  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  sink_never_ready();
  start_acquisition();

  wait_sample(param("clear_at") - 300);
  resident_total = 0;
  for (int channel = 0; channel < 8; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    resident_total += resident;
  end
  if (resident_total < 3)
    fail($sformatf("only %0d events queued before ACQ_EN is cleared", resident_total));

  // clear ACQ_EN with the event of channel 10 open, then let the queue drain
  wait_sample(param("clear_at"));
  stop_acquisition();
  clear_cycle = apb_last_cycle;
  sink_random(40);

  // STATUS back to back until STOPPED sets
  stopped = 1'b0;
  last_clear_latch = clear_cycle;
  latch_cycle = clear_cycle;
  while (!stopped) begin
    apb_read(STATUS, status);
    latch_cycle = apb_setup_cycle + 1;
    stopped = status[StatusStopped];
    if (!stopped) last_clear_latch = latch_cycle;
    if (cycle - clear_cycle > 200_000) begin
      fail("STATUS.STOPPED not set 200000 cycles after ACQ_EN was cleared");
      break;
    end
  end
  wait_stream_idle(256, 100_000);

  // STOPPED sets only once the last event has left and 64 cycles have passed
  events_of(-1, found);
  last_event = found.size() > 0 ? found[$].last_cycle : 0;
  if (stopped) begin
    if (latch_cycle < last_event + StoppedDelay) begin
      fail(
          $sformatf(
          "STOPPED read set at cycle %0d, the last event left at cycle %0d", latch_cycle, last_event
          ));
    end
    if (last_clear_latch > last_event + StoppedDelay + StoppedSlack) begin
      fail($sformatf(
           "STOPPED still clear at cycle %0d, the last event left at cycle %0d",
           last_clear_latch,
           last_event
           ));
    end
  end
  wait_cycles(1000);
  apb_read(STATUS, status);
  expect_flag("STATUS.STOPPED 1000 cycles later", status[StatusStopped], 1'b1);

  // the open event was sent, and nothing opened after the clear
  events_of(int'(param("open_channel")), found);
  expect_count("events of the channel open at the clear", found.size(), 1);
  events_of(11, found);
  expect_count("events of channel 11, which pulsed after the clear", found.size(), 0);
  read_all_groups();
endtask
