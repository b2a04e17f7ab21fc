// A PTime wrap, a PPS edge and an event open in one sample period, with the
// TIME_SET write completing at each of the four cycle phases

localparam int TimeSetMains = 4;
localparam logic [23:0] TimeSetStime[4] = '{24'h000009, 24'h5A5A5A, 24'h7FFFFF, 24'hFFFFFF};

// Period boundaries of an unskewed stimulus sit on multiples of four edges.
function automatic longint period_of_edge(input longint clock_edge);
  return clock_edge / 4;
endfunction

// A TIME_SET write completing at edge W loads the counter at the first
// period that starts after cycle W + 1.
function automatic longint time_set_load_period(input longint write_edge);
  return (write_edge + 2 + 3) / 4;
endfunction

task automatic wait_edge(input longint target);
  while (longint'(cycle) < target) begin
    @(posedge clk);
    if (cycle % 1024 == 0) kick();
  end
  kick();
endtask

// Measure, from a call made just after an edge, how many edges until the
// setup edge and until the edge that completes the access.
task automatic measure_apb_timing(output longint setup_offset, output longint latency);
  logic [31:0] unused;
  longint call_edge;
  @(posedge clk);
  call_edge = longint'(cycle);
  apb_read(ID, unused);
  setup_offset = longint'(apb_setup_cycle) - call_edge;
  latency      = longint'(apb_last_cycle) - call_edge;
endtask

// Read {TIME_NOW_HI, TIME_NOW_LO} with the first access cycle of the LO read
// at the given phase, at or after earliest_access. The read returns the count
// of three cycles before its first access cycle, and period is that cycle's.
task automatic read_time_now(input longint earliest_access, input int access_phase,
                             input longint setup_offset, output longint period,
                             output logic [47:0] value);
  longint call_edge;
  longint access;
  logic [31:0] low;
  logic [31:0] high;

  call_edge = longint'(cycle) + 1;
  while (call_edge + setup_offset + 1 < earliest_access ||
         (call_edge + setup_offset + 1) % 4 != access_phase) begin
    call_edge++;
  end
  access = call_edge + setup_offset + 1;
  wait_edge(call_edge);
  apb_read(TIME_NOW_LO, low);
  if (longint'(apb_setup_cycle) + 1 != access) begin
    fail($sformatf(
         "TIME_NOW_LO access began at edge %0d, planned for %0d", apb_setup_cycle + 1, access));
  end
  apb_read(TIME_NOW_HI, high);
  period = period_of_edge(access - 3);
  value  = {high[23:0], low[23:0]};
endtask

// Load {stime, ptime} so that the counter reads it at sample period
// at_period, with the CMD write completing at an edge of the given phase and
// the load no earlier than period load_at. TIME_NOW reads before and after
// the command check the load period.
//
// These reads are taken at phase 3, so a read that takes its value up to three
// cycles early still sees the same period. The read time itself is checked at
// every phase by time_now_read_phases.
task automatic time_set_at_phase(
    input int phase, input logic [23:0] stime, input logic [23:0] ptime, input longint at_period,
    input longint load_at, output longint load_period, output logic [47:0] loaded);
  longint call_edge;
  longint latency;
  longint setup_offset;
  longint write_edge;
  longint before_period;
  longint after_period;
  logic [47:0] before_value;
  logic [47:0] after_value;
  logic [47:0] expected;

  wait_status(StatusStopped, 1'b1, 20_000);
  measure_apb_timing(setup_offset, latency);
  apb_write(TIME_LOAD_HI, 32'(stime));
  read_time_now(longint'(cycle) + 1, 3, setup_offset, before_period, before_value);

  // plan the CMD write
  call_edge = longint'(cycle) + 4 * latency + 8;
  forever begin
    write_edge = call_edge + latency;
    if (write_edge % 4 == phase && time_set_load_period(write_edge) >= load_at) break;
    call_edge++;
  end
  load_period = time_set_load_period(write_edge);
  loaded = {stime, at_period < 0 ? ptime : 24'(ptime - 24'(at_period - load_period))};
  apb_write(TIME_LOAD_LO, 32'(loaded[23:0]));
  wait_edge(call_edge);
  apb_write(CMD, TIME_SET);
  if (longint'(apb_last_cycle) != write_edge) begin
    fail($sformatf("TIME_SET completed at edge %0d, planned for %0d", apb_last_cycle, write_edge));
  end
  note($sformatf(
       "phase %0d: TIME_SET done at edge %0d, loads %012h at period %0d",
       phase,
       write_edge,
       loaded,
       load_period
       ));

  // two reads, the first as early as it can be
  for (int read_index = 0; read_index < 2; read_index++) begin
    read_time_now(longint'(cycle) + 1, 3, setup_offset, after_period, after_value);
    if (after_period >= load_period) expected = loaded + 48'(after_period - load_period);
    else expected = before_value + 48'(after_period - before_period);
    if (after_value != expected) begin
      fail($sformatf(
           "phase %0d: TIME_SET done at edge %0d, load due at period %0d, TIME_NOW at period %0d reads %012h, expected %012h",
           phase,
           write_edge,
           load_period,
           after_period,
           after_value,
           expected
           ));
    end
  end
endtask

// Packets of one kind that arrived from index first_index on
function automatic void packets_since(input logic [2:0] kind, input int first_index,
                                      ref int found[$]);
  int every[$];
  packets_of_type(kind, every);
  found.delete();
  foreach (every[index]) if (every[index] >= first_index) found.push_back(every[index]);
endfunction

// The load carry, then the wrap carry and the PPS packet of the wrap period,
// then exactly one event at PTime 0 of the new STime.
task automatic check_wrap(input int phase, input logic [23:0] stime, input int first_index,
                          input int events_before, input longint pps_edge);
  int carries[$];
  int pps[$];
  event_t found[$];
  int load_index;
  int wrap_index;
  logic [23:0] wrapped;
  string where;

  wrapped = stime + 24'h1;
  where   = $sformatf("phase %0d, STime %06h", phase, stime);
  packets_since(PACKET_CARRY, first_index, carries);
  packets_since(PACKET_PPS, first_index, pps);

  load_index = -1;
  wrap_index = -1;
  foreach (carries[index]) begin
    logic [31:0] header;
    header = packet_word(carries[index], 0);
    if (carry_load(header) && header_stime(header) == stime) load_index = carries[index];
    if (!carry_load(header) && header_stime(header) == wrapped) wrap_index = carries[index];
  end
  expect_count($sformatf("%s: carry packets", where), carries.size(), 2);
  if (load_index < 0) fail($sformatf("%s: no load carry packet", where));
  if (wrap_index < 0) fail($sformatf("%s: no carry packet to STime %06h", where, wrapped));
  if (load_index >= 0 && wrap_index >= 0 && load_index > wrap_index) begin
    fail($sformatf("%s: the wrap carry left before the load carry", where));
  end

  if (pps.size() != 1) begin
    fail($sformatf("%s: %0d PPS packets, expected 1", where, pps.size()));
  end else begin
    expect_count($sformatf("%s: PPS STime", where), header_stime(packet_word(pps[0], 0)), wrapped);
    expect_count($sformatf("%s: PPS PTime", where), time_ptime(packet_word(pps[0], 1)), 0);
    expect_count($sformatf("%s: PPS fraction", where), time_fraction(packet_word(pps[0], 1)),
                 4 * (pps_edge % 4));
    if (wrap_index > pps[0]) fail($sformatf("%s: the PPS packet left before its carry", where));
  end

  events_of(0, found);
  if (found.size() != events_before + 1) begin
    fail($sformatf("%s: %0d events on the wrap, expected 1", where, found.size() - events_before));
  end else begin
    expect_count($sformatf("%s: event STime bits", where), event_stime_lsb(found[$].body),
                 wrapped[3:0]);
    expect_count($sformatf("%s: event PTime", where), event_ptime(found[$].body), 0);
  end
endtask

task automatic test_time_rollover_pps_event();
  event_t found[$];
  logic [47:0] loaded;
  longint load_period;
  longint pilot_open;
  longint main_open;
  longint pps_edge;
  int phase;
  int first_index;
  int events_before;

  bring_up();
  apb_write(CH_THR(0), thr(40, 64));
  apb_write(CH_MODE(0), BASELINE_SUB);
  commit_and_wait();

  // calibration load, then the pilot pulse tells where the trigger opens
  time_set_at_phase(1, 24'h5, 24'h0, -1, -1, load_period, loaded);
  start_acquisition();
  wait_sample(param("pilot") + 1000);
  wait_stream_idle(64, 20_000);
  events_of(0, found);
  if (found.size() != 1) begin
    fail($sformatf("%0d pilot events, expected 1", found.size()));
    return;
  end
  pilot_open = longint'(event_ptime(found[0].body)) + load_period;
  note($sformatf("pilot opened at period %0d", pilot_open));

  // one main pulse per phase, the first phase rotated by the seed
  for (int main_index = 0; main_index < TimeSetMains; main_index++) begin
    phase = int'((seed + main_index) % 4);
    main_open = pilot_open + param("spacing") * (main_index + 1);
    stop_acquisition();
    wait_stream_idle(64, 20_000);
    first_index = u_sink.received.size();
    events_of(0, found);
    events_before = found.size();

    // the wrap on the main pulse's open
    time_set_at_phase(phase, TimeSetStime[phase], 24'h0, main_open, -1, load_period, loaded);
    start_acquisition();

    // The PPS task raises the input mid-cycle after the next edge, so the
    // port first samples it high two edges after the call.
    pps_edge = 4 * main_open + phase;
    wait_edge(pps_edge - 2);
    fork
      pps_pulse(8);
    join_none
    wait_sample(main_open + 1000);
    wait_stream_idle(64, 20_000);
    if (longint'(u_time.last_pps_edge) != pps_edge) begin
      fail($sformatf("PPS edge sampled at %0d, planned for %0d", u_time.last_pps_edge, pps_edge));
    end
    check_wrap(phase, TimeSetStime[phase], first_index, events_before, pps_edge);
  end
endtask
