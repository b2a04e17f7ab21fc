// TIME_SET loads that set the count back onto the start of a baseline block,
// with the samples before each load gated by saturation

// Sample n starts at port cycle 4 * n + LockEdge with the reset released at
// phase 0 and no lane skew.
localparam longint LockEdge = 28;

// Write TIME_SET so that the load lands at sample `at`: the write completes
// two to five cycles before the sample starts.
task automatic load_count_at(input longint at, input longint value);
  apb_write(TIME_LOAD_HI, 32'(value >> 24));
  apb_write(TIME_LOAD_LO, 32'(value & 24'hff_ffff));
  wait_edge(4 * at + LockEdge - 7);
  apb_write(CMD, TIME_SET);
  if (apb_last_cycle + 2 <= 4 * (at - 1) + LockEdge || apb_last_cycle + 2 > 4 * at + LockEdge) begin
    fail($sformatf(
         "TIME_SET completed at cycle %0d, which does not load at sample %0d", apb_last_cycle, at));
  end
endtask

// The group latches BASELINE at the FLUX read, in the middle of the block
// that starts at the load, where the delayed result shows.
task automatic read_baseline_at(input int channel, input longint sample);
  logic [31:0] flux, baseline;
  wait_edge(4 * sample + LockEdge - 1);
  apb_read(FLUX(channel), flux);
  apb_read(BASELINE(channel), baseline);
  note($sformatf("BASELINE(%0d) %0d latched at sample %0d", channel, $signed(baseline[15:0]), sample
       ));
endtask

task automatic test_time_set_block_start();
  logic [31:0] value;
  longint at;
  longint count;
  int channel;
  event_t found[$];

  bring_up();
  for (int index = 0; index < param("cases"); index++) begin
    channel = int'(param($sformatf("channel_%0d", index)));
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1500, 1600));
  end
  apb_write(FILTER, filter(2, 3, 16'hffff));
  apb_write(SAT_HOLDOFF, 1);
  commit_and_wait();
  wait_status(StatusStopped, 1'b1, 2_000);

  for (int index = 0; index < param("cases"); index++) begin
    at = param($sformatf("load_at_%0d", index));
    count = param($sformatf("load_value_%0d", index));
    channel = int'(param($sformatf("channel_%0d", index)));
    load_count_at(at, count);
    if (index == param("cases") - 1) begin
      // a second load four samples later, back onto the same block start
      load_count_at(param("second_load_at"), param("second_load_value"));
    end
    start_acquisition();
    read_baseline_at(channel, (index == param("cases") - 1) ? at + 8 : at + 5);
    read_baseline_at(channel, at + 30);

    // the count runs on from the load
    apb_read(TIME_NOW_LO, value);
    if (index == param("cases") - 1) count = param("second_load_value") - param("second_load_at");
    else count = count - at;
    expect_count($sformatf("TIME_NOW_LO after load %0d", index), value[23:0],
                 24'((longint'(cycle) - 3 - 1 - 3 - LockEdge) / 4 + count));

    // the pulse after the load reports, then the block stops for the next load
    wait_edge(4 * (at + 1000) + LockEdge);
    stop_acquisition();
    wait_status(StatusStopped, 1'b1, 4_000);
    events_of(channel, found);
    expect_count($sformatf("events of channel %0d after load %0d", channel, index), found.size(),
                 1);
  end
  read_all_groups();
endtask
