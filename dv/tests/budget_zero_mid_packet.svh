// An event packet that meets LINK_BUDGET 0 with its counter holding one packet's credits

// Wait for the count-th PPS packet since the last reset.
task automatic wait_pps_packets(input int count, input longint limit, input string what);
  int pps[$];
  longint unsigned start;
  start = cycle;
  forever begin
    packets_of_type(PACKET_PPS, pps);
    if (pps.size() >= count) return;
    if (cycle - start > limit) begin
      fail($sformatf("%s: PPS packet %0d not on the stream within %0d cycles (stream %s)", what,
                     count, limit, u_sink.words.size() > 0 ? "stopped inside a packet" : "idle"));
      return;
    end
    @(posedge clk);
  end
endtask

task automatic test_budget_zero_mid_packet();
  localparam longint PpsLimit = 4_000;
  event_t events[$];
  logic [31:0] flux, lost, sent, resident;
  longint unsigned budget_zero_cycle;
  int early_channel;
  int late_channel;
  int spacing;

  early_channel = int'(param("early_channel"));
  late_channel = int'(param("late_channel"));
  spacing = int'(param("spacing"));

  // A credit every 100 cycles fills the event counter to its cap long before
  // the first pulse. With BUDGET_BURST 1 the cap is two credits, one packet.
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(LINK_BUDGET, 45);
  apb_write(BUDGET_BURST, 1);
  commit_and_wait();
  start_acquisition();
  sink_always_ready();

  // LINK_BUDGET 0 reaches the scheduler at the boundary after the first PPS packet
  wait_sample(param("first"));
  apb_write(LINK_BUDGET, 0);
  commit_and_wait();
  pps_pulse(8);
  wait_pps_packets(1, PpsLimit, "budget 0 committed");
  budget_zero_cycle = cycle;

  // The early event is paid from the credits in hand and must complete. A
  // PPS packet behind it must still go out.
  wait_sample(param("first") + 2 * spacing);
  pps_pulse(8);
  wait_pps_packets(2, PpsLimit, "behind the event paid from the last credits");
  if (u_sink.words.size() != 0) fail("the stream stopped inside a packet with LINK_BUDGET 0");
  events_of(-1, events);
  expect_count("event packets since LINK_BUDGET went to 0", events.size(), 1);
  if (events.size() == 1) expect_count("channel of that event", event_channel(events[0].header),
                                       early_channel);

  // The late event finds the counter empty and waits whole, and so never
  // blocks the PPS packet behind it.
  wait_sample(param("first") + 4 * spacing);
  pps_pulse(8);
  wait_pps_packets(3, PpsLimit, "beside the event waiting for credits");
  if (u_sink.words.size() != 0) fail("the stream stopped inside a packet with LINK_BUDGET 0");
  events_of(late_channel, events);
  expect_count($sformatf("events of channel %0d sent with LINK_BUDGET 0", late_channel),
               events.size(), 0);
  read_group(late_channel, flux, lost, sent, resident);
  expect_count($sformatf("RESIDENT(%0d) with LINK_BUDGET 0", late_channel), resident, 1);

  // Lifting the budget releases the waiting event.
  apb_write(LINK_BUDGET, 4500);
  commit_and_wait();
  pps_pulse(8);
  wait_pps_packets(4, PpsLimit, "after the budget was lifted");
  wait_stream_idle(256, 20_000);
  events_of(late_channel, events);
  expect_count($sformatf("events of channel %0d after the budget was lifted", late_channel),
               events.size(), 1);
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    expect_count($sformatf("RESIDENT(%0d) at the end", channel), resident, 0);
  end
  note($sformatf("LINK_BUDGET 0 in force from cycle %0d", budget_zero_cycle));
  stop_acquisition();
endtask
