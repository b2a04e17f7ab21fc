// Event words paced by LINK_BUDGET, bursts capped by BUDGET_BURST, and random drops

// Handshake cycles of the event words whose packets start in [from, to]
function automatic void event_word_cycles(input longint unsigned from, input longint unsigned to,
                                          ref longint unsigned words[$]);
  words.delete();
  foreach (u_sink.received[index]) begin
    if (u_sink.received[index].first_cycle >= from && u_sink.received[index].first_cycle <= to &&
        is_event_packet(
            u_sink.received[index].words[0]
        )) begin
      words.push_back(u_sink.received[index].first_cycle);
      words.push_back(u_sink.received[index].last_cycle);
    end
  end
  words.sort();
endfunction

// No stretch of the stream carries more words than the burst, the credits
// earned over it and the given slack. Every credit earned is used while
// words wait.
function automatic void check_pacing(input string round_name, ref longint unsigned words[$],
                                     input int burst, input int slack, input int credit_cycles);
  longint allowed;
  if (words.size() < 2 * burst) begin
    fail($sformatf("%s: %0d event words, too few to show the budget", round_name, words.size()));
    return;
  end
  for (int last = 1; last < words.size(); last++) begin
    for (int start = 0; start < last; start++) begin
      allowed = burst + slack + longint'(words[last] - words[start]) / credit_cycles + 1;
      if (last - start + 1 > allowed) begin
        fail($sformatf(
             "%s: %0d event words from cycle %0d to %0d, at most %0d allowed",
             round_name,
             last - start + 1,
             words[start],
             words[last],
             allowed
             ));
        return;
      end
    end
  end
  if (longint'(words[$] - words[0]) > longint'(words.size() - burst) * credit_cycles + 40) begin
    fail($sformatf(
         "%s: %0d event words took %0d cycles with a credit every %0d",
         round_name,
         words.size(),
         words[$] - words[0],
         credit_cycles
         ));
  end
endfunction

task automatic test_budget_burst_cap();
  // LINK_BUDGET 450 earns one credit every 10 cycles
  localparam int CreditCycles = 10;
  longint unsigned words[$];
  longint unsigned round_start;
  logic [31:0] flux, lost, sent, resident;
  longint unsigned total_lost;
  longint unsigned eng_start;
  int eng[$];
  bit at_header;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(LINK_BUDGET, 450);
  apb_write(BUDGET_BURST, 16);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();
  start_acquisition();

  // full burst after a long idle stretch
  round_start = 4 * param("first");
  wait_sample(param("first") + 1500);
  event_word_cycles(round_start, 4 * (param("first") + 1500), words);
  check_pacing("round 0", words, 16, 0, CreditCycles);
  if (words.size() >= 16 && words[15] - words[0] > 32) begin
    fail($sformatf(
         "round 0: the first 16 words took %0d cycles with 16 credits in hand", words[15] - words[0]
         ));
  end

  // A lower burst acts at the next packet boundary, with 16 credits in hand.
  // One packet may still be paid at the old cap, hence two words of slack.
  apb_write(BUDGET_BURST, 2);
  apb_write(SHARE, 1);
  apb_write(RAMP, 1);
  apb_write(LFSR_SEED, 32'h5555);
  commit_and_wait();
  round_start = 4 * (param("first") + param("spacing"));
  wait_sample(param("first") + param("spacing") + 1500);
  event_word_cycles(round_start, 4 * (param("first") + param("spacing") + 1500), words);
  check_pacing("round 1", words, 2, 2, CreditCycles);

  // Three events a channel pile up behind a stalled sink. With SHARE 1 and
  // RAMP 1 the third of each channel is dropped when its draw is under 128.
  // Channel 5 draws from seed 1, since 0x5555 ^ (0x1111 * 5) is zero.
  wait_sample(param("first") + 2 * param("spacing") - 100);
  sink_never_ready();
  wait_sample(param("first") + 2 * param("spacing") + 1700);
  sink_always_ready();
  wait_stream_idle(64, 100_000);
  total_lost = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total_lost += lost;
  end
  if (total_lost == 0) fail("no random drop with SHARE 1 and three events a channel resident");

  // The engineering packet goes at one word a cycle while events wait for
  // credits, one every 50 cycles at LINK_BUDGET 90. The burst is lowered to
  // 1 during the packet, by whose end about four credits have been earned.
  apb_write(LINK_BUDGET, 90);
  commit_and_wait();
  wait_sample(param("late_round"));
  eng_start = cycle;
  at_header = 1'b1;
  forever begin
    @(posedge clk);
    if (tvalid && tready) begin
      if (at_header && is_eng_packet(tdata)) break;
      at_header = tlast;
    end
    if (cycle - eng_start > 8_000) begin
      fail("no engineering packet 1 ms after lock");
      break;
    end
  end
  apb_write(BUDGET_BURST, 1);
  apb_write(COMMIT, 1);
  wait_sample(param("late_round") + 1500);
  wait_stream_idle(64, 100_000);
  packets_of_type(PACKET_ENG, eng);
  if (eng.size() != 1) begin
    fail($sformatf("%0d engineering packets, expected 1", eng.size()));
  end else begin
    expect_count("engineering packet handshake cycles",
                 u_sink.received[eng[0]].last_cycle - u_sink.received[eng[0]].first_cycle + 1, 189);
    event_word_cycles(u_sink.received[eng[0]].last_cycle + 1, cycle, words);
    check_pacing("round 3 after the engineering packet", words, 1, 2, 50);
  end

  wait_sample(param("end") - 200);
  stop_acquisition();
endtask
