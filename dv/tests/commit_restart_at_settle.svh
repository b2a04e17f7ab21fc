// A restarting take a few samples before an earlier restart settles. Each
// round commits a new CH_PZ that every channel takes at take_N, and a second
// one taken at second_N, 3, 1, 2 or 4 samples before the first restart's
// shaping settles. The channel is not live from second_N + 1 until the
// second restart has settled, so the settle point of the first is not live
// and the square that rises there on channel 4 is no event. Acquisition
// stops after each round, so LIVE is compared exactly.

// The group reads latch LIVE, so each round reads it with acquisition stopped.
task automatic read_live_stopped();
  logic [31:0] flux, lost, sent, resident, live;
  stop_acquisition();
  wait_cycles(64);
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    apb_read(LIVE(channel), live);
  end
  start_acquisition();
endtask

// New CH_PZ on every channel, committed so that the access completes at edge `done`
task automatic commit_pz_at(input int value, input longint unsigned done);
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_PZ(channel), 32'(value + channel));
  end
  apb_write_done_at(COMMIT, 1, done);
endtask

task automatic test_commit_restart_at_settle();
  longint take;
  longint second;
  int rounds;
  int settle;

  rounds = int'(param("rounds"));
  settle = 4 + 2 * int'(param("rise")) + int'(param("flat"));
  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_THR(channel), thr(40, 64));
    apb_write(CH_SHAPE(channel), shape(int'(param("rise")), int'(param("flat")), 0));
  end
  apb_write(FILTER, filter(2, 3, 16));
  commit_and_wait();
  start_acquisition();

  // A take at sample n has its slot-0 status in M(n) + 18, so a COMMIT that
  // completes in M(n) + 17 is taken at n on every slot.
  for (int index = 0; index < rounds; index++) begin
    take = param($sformatf("take_%0d", index));
    second = param($sformatf("second_%0d", index));
    wait_sample(take - 40);
    commit_pz_at(100 + 40 * index, 4 * take + 17);
    commit_pz_at(120 + 40 * index, 4 * second + 17);
    wait_sample(second + settle + 40);
    read_live_stopped();
  end
endtask
