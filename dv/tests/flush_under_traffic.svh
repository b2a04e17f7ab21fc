// FLUSH with a packet held on the stalled stream and events resident on several channels

task automatic test_flush_under_traffic();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] status;
  logic [31:0] held_header;
  longint unsigned packets_before;
  longint unsigned flush_cycle;
  longint resident_total;
  longint lost_before;
  longint lost_after;
  int resident_channels;
  int index;

  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  sink_never_ready();
  start_acquisition();

  // the queue fills behind the stalled sink
  wait_sample(param("flush_at") - 1500);
  read_all_groups();
  wait_sample(param("flush_at") - 200);
  resident_total = 0;
  resident_channels = 0;
  lost_before = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    resident_total += resident;
    lost_before += lost;
    if (resident != 0) resident_channels++;
  end
  if (resident_total < 8 || resident_channels < 3) begin
    fail($sformatf(
         "only %0d events resident on %0d channels before the flush",
         resident_total,
         resident_channels
         ));
  end
  if (tvalid !== 1'b1) fail("no packet is presented on the stalled stream before the flush");
  held_header = tdata;
  packets_before = u_sink.packets;

  // flush, then alternate STATUS polls and group reads until it is done
  wait_sample(param("flush_at"));
  apb_write(CMD, FLUSH);
  flush_cycle = apb_last_cycle;
  index = 0;
  forever begin
    apb_read(STATUS, status);
    if (!status[StatusFlushBusy]) break;
    if (cycle - flush_cycle > 40_000) begin
      fail("STATUS.FLUSH_BUSY still set 40000 cycles after FLUSH");
      break;
    end
    read_group(index % NumChannels, flux, lost, sent, resident);
    index++;
  end
  note($sformatf(
       "flush done after %0d cycles, %0d group reads during it", cycle - flush_cycle, index));

  // the held packet is still there, and every removed event is in LOST
  if (tvalid !== 1'b1 || tdata !== held_header) begin
    fail($sformatf("the packet presented before the flush (%08h) is no longer held", held_header));
  end
  expect_count("packets while the sink was stalled", u_sink.packets, packets_before);
  lost_after = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    lost_after += lost;
  end
  if (lost_after - lost_before < resident_total - 1) begin
    fail($sformatf(
         "LOST rose by %0d over the flush, %0d events were resident besides the held one",
         lost_after - lost_before,
         resident_total - 1
         ));
  end

  // the held packet leaves first, then traffic resumes
  sink_random(70);
  wait_packets(packets_before + 1, 10_000);
  if (u_sink.packets > packets_before && u_sink.received[packets_before].words[0] !== held_header)
  begin
    fail($sformatf(
         "first packet after the flush has header %08h, the held one was %08h",
         u_sink.received[packets_before].words[0],
         held_header
         ));
  end
  wait_sample(param("resume") + 2000);
  read_all_groups();
  wait_sample(param("resume") + 4000);
  read_all_groups();
  wait_sample(param("end") - 500);
  stop_acquisition();
  if (u_sink.packets < packets_before + 20) begin
    fail($sformatf("only %0d packets after the flush", u_sink.packets - packets_before));
  end
endtask
