// A restarting take a few samples before a baseline reacquisition settles.
// In FIXED mode a square on every channel opens an event that MAX_DURATION
// closes by force, so the baseline window refills and the channel settles at
// the block start S where the eighth block comes into use. A new CH_PZ is
// taken 3, 1, 2 or 4 samples before S, and S is not live.

task automatic test_commit_restart_at_reacquisition();
  longint take;
  int rounds;

  rounds = int'(param("rounds"));
  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(QUAL, qual(1, 12));
  apb_write(FILTER, filter(0, 3, 16));
  apb_write(MAX_DURATION, 32'(param("max_duration")));
  apb_write(NORMAL_DEADTIME, 16);
  commit_and_wait();
  start_acquisition();

  for (int index = 0; index < rounds; index++) begin
    take = param($sformatf("take_%0d", index));
    wait_sample(param($sformatf("open_%0d", index)) - 40);
    for (int channel = 0; channel < NumChannels; channel++) begin
      apb_write(CH_PZ(channel), 32'(100 + 40 * index + channel));
    end
    apb_write_done_at(COMMIT, 1, 4 * take + 17);
    wait_sample(param($sformatf("settle_%0d", index)) + 200);
    read_live_stopped();
  end
endtask
