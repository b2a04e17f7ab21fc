// Carry, PPS, UTC and engineering packets between events while the sink
// holds TREADY low at random

task automatic test_time_packets_backpressure();
  int carry[$];
  int pps[$];
  int utc[$];
  int eng[$];
  int pps_sent;
  int utc_sent;
  int loads;
  logic [31:0] header;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();

  // Load PTime just short of its wrap, so a LOAD carry leaves at once and a
  // wrap carry follows while the traffic runs.
  apb_write(TIME_LOAD_HI, 32'h0000_0123);
  apb_write(TIME_LOAD_LO, 32'(24'hff_ffff - param("wrap_after")));
  wait_status(StatusStopped, 1'b1, 10_000);
  apb_write(CMD, TIME_SET);
  start_acquisition();
  sink_random(param("ready_percent"));

  // PPS edges and UTC strobes, some of them a few cycles apart
  pps_sent = 0;
  utc_sent = 0;
  wait_sample(FirstTrafficSample);
  while (longint'(cycle) < 4 * (param("end") - 3000)) begin
    pps_pulse(4);
    pps_sent++;
    wait_cycles(200 + 13 * pps_sent);
    utc_send(32'h5500_0000 + 32'(utc_sent));
    utc_sent++;
    wait_cycles(1);
    utc_send(32'h5500_0000 + 32'(utc_sent));
    utc_sent++;
    wait_cycles(param("time_spacing"));
  end
  stop_acquisition();
  sink_always_ready();
  wait_stream_idle(256, 400_000);

  packets_of_type(PACKET_CARRY, carry);
  packets_of_type(PACKET_PPS, pps);
  packets_of_type(PACKET_UTC, utc);
  packets_of_type(PACKET_ENG, eng);
  expect_count("PPS packets", pps.size(), pps_sent);
  expect_count("UTC packets", utc.size(), utc_sent);
  loads = 0;
  foreach (carry[index]) begin
    header = packet_word(carry[index], 0);
    loads += int'(header[25]);
  end
  expect_count("LOAD carry packets", loads, 1);
  if (carry.size() < 2) fail($sformatf("%0d carry packets, expected a load and a wrap", carry.size()));
  if (eng.size() < 1) fail("no engineering packet at a 1 ms period");
endtask
