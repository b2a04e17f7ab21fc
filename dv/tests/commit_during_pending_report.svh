// A threshold and PEAK_DELAY commit that turns pending while an event awaits
// its report

localparam int PendingChannel = 3;
localparam int LongPeakDelay = 1000;

function automatic int unsigned compressed_energy(input logic [16:0] payload);
  logic [3:0] exponent;
  logic [2:0] mantissa;
  exponent = payload[16:13];
  mantissa = payload[12:10];
  if (exponent == 0) return int'(mantissa);
  return (8 + int'(mantissa)) << (exponent - 1);
endfunction

task automatic test_commit_during_pending_report();
  event_t found[$];
  logic [31:0] pending;
  logic [31:0] flux;
  logic [31:0] baseline_before;
  logic [31:0] baseline_after;
  longint first;

  first = param("first");
  bring_up();
  apb_write(NORMAL_DEADTIME, 16);
  apb_write(ENERGY, energy(LongPeakDelay, 8, 6));
  commit_and_wait();
  start_acquisition();

  // baseline of the blocks before the open, held until the report
  wait_sample(first + 100);
  apb_read(FLUX(PendingChannel), flux);
  apb_read(BASELINE(PendingChannel), baseline_before);

  // The pulse has closed and its dead time has ended, but the report point
  // is PEAK_DELAY + PILEUP_GUARD after the open.
  wait_sample(param("commit_at"));
  apb_write(CH_THR(PendingChannel), thr(400, 800));
  apb_write(ENERGY, energy(40, 8, 6));
  apb_write(COMMIT, 1);

  wait_sample(first + LongPeakDelay - 100);
  apb_read(COMMIT_PENDING, pending);
  expect_count("COMMIT_PENDING before the report point", pending[15:0], 1 << PendingChannel);
  apb_read(FLUX(PendingChannel), flux);
  apb_read(BASELINE(PendingChannel), baseline_after);
  expect_count("BASELINE while the event awaits its report", baseline_after, baseline_before);
  wait_sample(first + LongPeakDelay + 150);
  apb_read(COMMIT_PENDING, pending);
  expect_count("COMMIT_PENDING after the report point", pending[15:0], 0);

  wait_sample(param("probe") + 1000);
  wait_stream_idle(64, 50_000);

  // The pulse under the new THR_HI makes no event, and the first event is
  // measured long after its pulse.
  events_of(PendingChannel, found);
  expect_count("events", found.size(), 2);
  if (found.size() == 2) begin
    if (compressed_energy(event_payload(found[0].header)) >= 64) begin
      fail($sformatf(
           "first event energy %0d, expected the old PEAK_DELAY's near-zero value",
           compressed_energy(
               event_payload(found[0].header)
           )
           ));
    end
    if (compressed_energy(event_payload(found[1].header)) < 256) begin
      fail($sformatf(
           "probe event energy %0d, expected a PEAK_DELAY of 40 on the flat top",
           compressed_energy(
               event_payload(found[1].header)
           )
           ));
    end
    if (found[1].last_cycle < 4 * param("probe")) fail("the second event is not the probe pulse");
  end
endtask
