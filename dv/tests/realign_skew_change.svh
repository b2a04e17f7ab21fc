// Two lanes change skew after lock, and REALIGN locks onto the new skew

task automatic test_realign_skew_change();
  logic [31:0] value;
  event_t found[$];
  event_t recent[$];
  logic [15:0] energies[NumChannels];
  logic [23:0] opens[NumChannels];
  longint spacing;
  longint unsigned relock_cycle;

  spacing = param("spacing");
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("change_at") - 200);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS before the skew change", value[7:0], 8'h0f);

  // lanes 0 and 2 fall one cycle behind and keep their old lock
  wait_sample(param("change_at"));
  change_lane_skew(0, int'(param("new_skew_0")));
  change_lane_skew(2, int'(param("new_skew_2")));
  wait_cycles(64);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS.LOCKED after the skew change", value[3:0], 4'hf);
  expect_count("LANE_STATUS.ALIGN_ERROR after the skew change", value[7:4], 4'b0101);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.ALIGN_ERROR after the skew change", value[IrqAlignError], 1'b1);

  wait_sample(param("realign_at") - 20);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS.ALIGN_ERROR just before REALIGN", value[7:4], 4'b0101);

  // relock on the new skew
  // The write is placed so that REALIGN acts two cycles after a slot-0
  // edge, where no lane has a marker.
  wait_sample(param("realign_at"));
  wait_cycles(1);
  apb_write(CMD, REALIGN);
  wait_status(StatusLocked, 1'b1, 2_000);
  relock_cycle = cycle;
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS after REALIGN", value[7:0], 8'h0f);
  apb_write(IRQ_STATUS, 32'h1 << IrqAlignError);
  wait_cycles(400);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.ALIGN_ERROR after the relock", value[IrqAlignError], 1'b0);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS.ALIGN_ERROR after the relock", value[7:4], 4'b0000);

  // One event a channel after the relock. Amplitudes grow with the channel
  // number, so the energies must too, and the opens are spacing samples apart.
  wait_sample(param("after") + spacing * NumChannels + 1000);
  wait_stream_idle(64, 100_000);
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    recent.delete();
    foreach (found[index]) begin
      if (found[index].last_cycle > relock_cycle) recent.push_back(found[index]);
    end
    expect_count($sformatf("channel %0d events after the relock", channel), recent.size(), 1);
    if (recent.size() == 1) begin
      energies[channel] = event_payload(recent[0].header) [15:0];
      opens[channel] = event_ptime(recent[0].body);
    end else begin
      energies[channel] = '0;
      opens[channel] = '0;
    end
  end
  for (int channel = 1; channel < NumChannels; channel++) begin
    if (energies[channel] <= energies[channel-1]) begin
      fail($sformatf(
           "energy of channel %0d (%0d) not above channel %0d (%0d) after the relock",
           channel,
           energies[channel],
           channel - 1,
           energies[channel-1]
           ));
    end
    if (int'(opens[channel] - opens[0]) < spacing * channel - 4 ||
        int'(opens[channel] - opens[0]) > spacing * channel + 4) begin
      fail($sformatf(
           "channel %0d opens %0d samples after channel 0 after the relock, expected %0d",
           channel,
           int'(opens[channel] - opens[0]),
           spacing * channel
           ));
    end
  end
  read_all_groups();
  stop_acquisition();
endtask
