// UTC words captured with the time code of their strobe

task automatic test_utc_capture();
  int utc[$];
  longint unsigned edges[$];
  logic [31:0] sent_words[$];
  logic [31:0] words[3];
  longint unsigned time_code;
  longint unsigned previous_code;

  bring_up();
  wait_sample(1500);

  for (int index = 0; index < 6; index++) begin
    sent_words.push_back(32'h6a00_0000 + 32'h0101 * index);
    utc_send(sent_words[index]);
    edges.push_back(u_time.last_utc_edge);
    wait_cycles(101 + 7 * index);
  end
  // strobes at the closest spacing the port allows, three cycles
  utc_send(32'hffff_fffe);
  edges.push_back(u_time.last_utc_edge);
  sent_words.push_back(32'hffff_fffe);
  wait_cycles(1);
  utc_send(32'h0000_0001);
  edges.push_back(u_time.last_utc_edge);
  sent_words.push_back(32'h0000_0001);
  wait_stream_idle(64, 10_000);

  packets_of_type(PACKET_UTC, utc);
  expect_count("UTC packets", utc.size(), edges.size());
  foreach (utc[index]) begin
    if (index >= edges.size()) break;
    foreach (words[word]) words[word] = packet_word(utc[index], word);
    expect_count($sformatf("UTC %0d word", index), words[2], sent_words[index]);
    time_code = ({header_stime(words[0]), time_ptime(words[1])} * 4) + time_fraction(words[1]) / 4;
    if (index > 0) begin
      expect_count($sformatf("UTC %0d time step in cycles", index), time_code - previous_code,
                   edges[index] - edges[index-1]);
    end
    previous_code = time_code;
  end
endtask
