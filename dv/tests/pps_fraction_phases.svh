// PPS edges at every cycle phase

task automatic test_pps_fraction_phases();
  int pps[$];
  longint unsigned edges[$];
  logic [31:0] words[3];
  logic [31:0] period;
  longint unsigned time_code;
  longint unsigned previous_code;

  bring_up();
  wait_sample(1500);

  // Each gap is a few sample periods plus one cycle, so the edges walk
  // through the four phases twice.
  for (int index = 0; index < 8; index++) begin
    pps_pulse(8);
    edges.push_back(u_time.last_pps_edge);
    wait_cycles(40 + index);
  end
  wait_stream_idle(64, 10_000);
  for (int phase = 0; phase < 4; phase++) begin
    bit seen;
    seen = 0;
    foreach (edges[index]) seen |= (edges[index] % 4) == phase;
    if (!seen) fail($sformatf("no PPS edge fell on phase %0d", phase));
  end
  apb_read(PPS_PERIOD, period);
  expect_count("PPS_PERIOD", period, edges[7] - edges[6]);

  packets_of_type(PACKET_PPS, pps);
  expect_count("PPS packets", pps.size(), edges.size());
  foreach (pps[index]) begin
    if (index >= edges.size()) break;
    foreach (words[word]) words[word] = packet_word(pps[index], word);
    expect_count($sformatf("PPS %0d fraction", index), time_fraction(words[1]),
                 4 * (edges[index] % 4));
    expect_count($sformatf("PPS %0d count", index), words[2],
                 index == 0 ? 0 : edges[index] - edges[index-1]);
    time_code = ({header_stime(words[0]), time_ptime(words[1])} * 4) + time_fraction(words[1]) / 4;
    if (index > 0) begin
      expect_count($sformatf("PPS %0d time step in cycles", index), time_code - previous_code,
                   edges[index] - edges[index-1]);
    end
    previous_code = time_code;
  end
endtask
