// A commit in mid-pulse takes effect after that pulse

task automatic test_commit_mid_pulse();
  event_t found[$];
  logic [31:0] pending;
  real ratio;

  bring_up();
  apb_write(CH_THR(9), thr(40, 64));
  apb_write(CH_MODE(9), BASELINE_SUB);
  apb_write(ENERGY, energy(40, 8, 6));
  commit_and_wait();
  start_acquisition();

  // halve the energy shift while the first pulse is open
  wait_sample(param("commit_at"));
  apb_write(ENERGY, energy(40, 8, 5));
  apb_write(CH_THR(9), thr(50, 80));
  apb_write(COMMIT, 1);
  wait_cycles(64);
  apb_read(COMMIT_PENDING, pending);
  if (pending[15:0] != 16'h0200) begin
    fail($sformatf("COMMIT_PENDING %04h in mid-pulse, expected only channel 9", pending[15:0]));
  end
  wait_sample(param("first") + 1000);
  apb_read(COMMIT_PENDING, pending);
  expect_count("COMMIT_PENDING after the pulse", pending[15:0], 0);

  wait_sample(param("second") + 1000);
  wait_stream_idle(64, 100_000);
  events_of(9, found);
  expect_count("channel 9 events", found.size(), 2);
  if (found.size() == 2) begin
    ratio = real'(event_payload(found[1].header) [15:0]) /
        real'(event_payload(found[0].header) [15:0] + 1);
    if (ratio < 1.8 || ratio > 2.2) begin
      fail($sformatf("energy ratio %.3f of equal pulses across the commit, expected 2", ratio));
    end
  end
endtask
