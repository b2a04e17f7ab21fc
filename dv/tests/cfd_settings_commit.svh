// CFD_DELAY, CFD_FRACTION, CFD_WINDOW, CFD_ARM and FAST_SHIFT committed under
// traffic, once in the middle of a pulse

task automatic test_cfd_settings_commit();
  event_t found[$];
  logic [31:0] pending;
  int timed;
  int mid_events;

  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();

  for (int index = 0; index < int'(param("commits")); index++) begin
    wait_sample(param($sformatf("commit_%0d_at", index)));
    apb_write(CFD, 32'(param($sformatf("commit_%0d_cfd", index))));
    apb_write(FILTER, filter(int'(param($sformatf("commit_%0d_fast_shift", index))), 4, 16));
    apb_write(COMMIT, 1);
  end
  wait_sample(param("traffic_end") + 1000);
  apb_read(COMMIT_PENDING, pending);
  expect_count("COMMIT_PENDING at the end", pending[15:0], 0);
  stop_acquisition();
  wait_stream_idle(256, 100_000);

  // The set written 5 samples into the directed pulse never arms. The event
  // keeps the set of its open, which times it.
  events_of(int'(param("mid_channel")), found);
  mid_events = 0;
  foreach (found[index]) begin
    if (found[index].last_cycle > 4 * param("mid_pulse") &&
        found[index].last_cycle < 4 * (param("mid_pulse") + 1000)) begin
      mid_events++;
      expect_flag("NO_CFD of the event open at the mid-pulse commit",
                  event_no_cfd(found[index].header), 1'b0);
    end
  end
  expect_count("events of the directed pulse", mid_events, 1);

  // bit-exact timing goes to the model; a run where nothing was timed is void
  events_of(-1, found);
  timed = 0;
  foreach (found[index]) if (!event_no_cfd(found[index].header)) timed++;
  if (timed < found.size() / 4) begin
    fail($sformatf("only %0d of %0d events timed", timed, found.size()));
  end
endtask
