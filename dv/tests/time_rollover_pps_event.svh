// A PTime wrap, a PPS edge and an event open in one sample period

// Load the counter so that it reads {stime, ptime} at sample period
// at_period (or at the load period itself when at_period is negative). The
// CMD write is timed to complete at an edge of phase 1, away from a period
// boundary, so the load lands on the period that starts three edges later.
// The latency of a write is measured first, since the completer may add wait
// states.
task automatic time_set_at_phase_one(input logic [23:0] stime, input logic [23:0] ptime,
                                     input longint at_period, output longint load_period);
  longint unsigned call_edge;
  longint unsigned latency;
  logic [23:0] loaded;

  wait_status(StatusStopped, 1'b1, 20_000);
  @(posedge clk);
  call_edge = cycle;
  apb_write(TIME_LOAD_HI, 32'(stime));
  latency   = apb_last_cycle - call_edge;

  // plan the CMD call well after the TIME_LOAD_LO write
  call_edge = cycle + 4 * latency + 8;
  while ((call_edge + latency) % 4 != 1) call_edge++;
  load_period = longint'((call_edge + latency + 3) / 4);
  loaded = at_period < 0 ? ptime : 24'(ptime - (at_period - load_period));
  apb_write(TIME_LOAD_LO, 32'(loaded));
  while (cycle < call_edge) @(posedge clk);
  apb_write(CMD, TIME_SET);
  if (apb_last_cycle != call_edge + latency) begin
    fail($sformatf(
         "TIME_SET completed at edge %0d, planned for %0d", apb_last_cycle, call_edge + latency));
  end
endtask

task automatic test_time_rollover_pps_event();
  event_t found[$];
  int carries[$];
  int pps[$];
  longint first_load;
  longint second_load;
  longint pilot_open;
  longint main_open;
  int carry_index;
  int pps_index;

  bring_up();
  apb_write(CH_THR(0), thr(40, 64));
  apb_write(CH_MODE(0), BASELINE_SUB);
  commit_and_wait();

  // first load, then the pilot pulse tells where the trigger opens
  time_set_at_phase_one(24'h5, 24'h0, -1, first_load);
  start_acquisition();
  wait_sample(param("pilot") + 1000);
  wait_stream_idle(64, 20_000);
  events_of(0, found);
  if (found.size() != 1) begin
    fail($sformatf("%0d pilot events, expected 1", found.size()));
    return;
  end
  pilot_open = longint'(event_ptime(found[0].body)) + first_load;
  main_open  = pilot_open + param("main") - param("pilot");
  note($sformatf("pilot opened at period %0d, main expected at %0d", pilot_open, main_open));

  // second load puts the wrap on the main pulse's open
  stop_acquisition();
  wait_stream_idle(64, 20_000);
  time_set_at_phase_one(24'h9, 24'h0, main_open, second_load);
  start_acquisition();

  // PPS sampled at phase 1 of the wrap period
  wait_sample(main_open);
  fork
    pps_pulse(8);
  join_none
  wait_sample(main_open + 1000);
  wait_stream_idle(64, 20_000);

  // carry, then PPS, both at the wrap; the event at PTime 0 of STime 10
  packets_of_type(PACKET_CARRY, carries);
  packets_of_type(PACKET_PPS, pps);
  carry_index = -1;
  foreach (carries[index]) begin
    if (!carry_load(
            packet_word(carries[index], 0)
        ) && header_stime(
            packet_word(carries[index], 0)
        ) == 24'hA)
      carry_index = carries[index];
  end
  if (carry_index < 0) fail("no carry packet to STime 10");
  if (pps.size() != 1) begin
    fail($sformatf("%0d PPS packets, expected 1", pps.size()));
  end else begin
    pps_index = pps[0];
    expect_count("PPS STime", header_stime(packet_word(pps_index, 0)), 24'hA);
    expect_count("PPS PTime", time_ptime(packet_word(pps_index, 1)), 0);
    if (carry_index > pps_index) fail("the PPS packet left before the carry packet of its wrap");
  end
  events_of(0, found);
  if (found.size() == 0) begin
    fail("no event on the wrap");
  end else begin
    expect_count("event STime bits", event_stime_lsb(found[$].body), 4'hA);
    expect_count("event PTime", event_ptime(found[$].body), 0);
  end
endtask
