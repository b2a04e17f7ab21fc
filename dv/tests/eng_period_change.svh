// ENG_PERIOD changed by COMMIT under traffic

task automatic test_eng_period_change();
  localparam int RequestMs[4] = '{2, 3, 4, 6};
  longint samples_per_ms;
  int eng[$];
  longint unsigned snapshot;
  longint unsigned boundary;
  logic [31:0] counts;

  samples_per_ms = param("samples_per_ms");
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(ENG_PERIOD, 2);
  commit_and_wait();
  start_acquisition();
  sink_random(80);

  // 1 ms from 2.5 ms, 3 ms from 4.5 ms, and 1 ms again from 5.5 ms
  wait_sample(samples_per_ms * 5 / 2);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();
  wait_sample(samples_per_ms * 9 / 2);
  apb_write(ENG_PERIOD, 3);
  commit_and_wait();
  wait_sample(samples_per_ms * 11 / 2);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();
  wait_sample(samples_per_ms * 13 / 2);
  stop_acquisition();
  wait_stream_idle(256, 200_000);

  // Requests at 2, 3, 4 and 6 ms. The snapshot is the sample two cycles
  // before the grant, so a grant at the boundary itself stamps the sample
  // before it.
  packets_of_type(PACKET_ENG, eng);
  expect_count("engineering packets", eng.size(), 4);
  foreach (eng[index]) begin
    if (index >= 4) break;
    snapshot = {packet_word(eng[index], 1) [23:0], packet_word(eng[index], 2) [27:4]};
    boundary = RequestMs[index] * samples_per_ms;
    if (snapshot + 1 < boundary || snapshot > boundary + 1000) begin
      fail($sformatf(
           "engineering packet %0d has its snapshot at sample %0d, expected just after %0d ms",
           index,
           snapshot,
           RequestMs[index]
           ));
    end
  end
  apb_read(ERROR_COUNTS, counts);
  expect_count("ERROR_COUNTS.ENG_MERGED", counts[31:24], 0);
endtask
