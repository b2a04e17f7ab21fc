// Lanes change skew after lock, and REALIGN locks onto the new skew, on the
// same grid and on grids one cycle earlier and later

// new skew of each lane in each round, and the ALIGN_ERROR bits it raises
localparam int RealignSkew[3][NumLanes] = '{'{1, 1, 1, 0}, '{0, 0, 0, 0}, '{0, 0, 0, 1}};
localparam logic [3:0] RealignErrors[3] = '{4'b0101, 4'b0111, 4'b1000};

task automatic test_realign_skew_change();
  logic [31:0] value;
  event_t found[$];
  event_t recent[$];
  logic [15:0] energies[NumChannels];
  logic [23:0] opens[NumChannels];
  longint spacing;
  longint unsigned relock_cycle;
  int skew_now[NumLanes];

  spacing  = param("spacing");
  skew_now = '{0, 1, 0, 0};
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();

  for (int round_index = 0; round_index < param("rounds"); round_index++) begin
    wait_sample(param($sformatf("change_at_%0d", round_index)) - 200);
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("LANE_STATUS before skew change %0d", round_index), value[7:0], 8'h0f);

    // the lanes that move keep their old lock
    wait_sample(param($sformatf("change_at_%0d", round_index)));
    for (int lane = 0; lane < NumLanes; lane++) begin
      if (RealignSkew[round_index][lane] != skew_now[lane]) begin
        change_lane_skew(lane, RealignSkew[round_index][lane]);
        skew_now[lane] = RealignSkew[round_index][lane];
      end
    end
    wait_cycles(64);
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("LANE_STATUS.LOCKED after skew change %0d", round_index), value[3:0],
                 4'hf);
    expect_count($sformatf("LANE_STATUS.ALIGN_ERROR after skew change %0d", round_index),
                 value[7:4], RealignErrors[round_index]);
    apb_read(IRQ_STATUS, value);
    expect_flag($sformatf("IRQ_STATUS.ALIGN_ERROR after skew change %0d", round_index),
                value[IrqAlignError], 1'b1);

    wait_sample(param($sformatf("realign_at_%0d", round_index)) - 20);
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("LANE_STATUS.ALIGN_ERROR just before REALIGN %0d", round_index),
                 value[7:4], RealignErrors[round_index]);

    // Relock on the new skew. The write is placed so that REALIGN acts two
    // cycles after a slot-0 edge, where no lane has a marker.
    wait_sample(param($sformatf("realign_at_%0d", round_index)));
    wait_cycles(1);
    apb_write(CMD, REALIGN);
    wait_status(StatusLocked, 1'b1, 2_000);
    relock_cycle = cycle;
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("LANE_STATUS after REALIGN %0d", round_index), value[7:0], 8'h0f);
    apb_write(IRQ_STATUS, 32'h1 << IrqAlignError);
    wait_cycles(400);
    apb_read(IRQ_STATUS, value);
    expect_flag($sformatf("IRQ_STATUS.ALIGN_ERROR after relock %0d", round_index),
                value[IrqAlignError], 1'b0);
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("LANE_STATUS.ALIGN_ERROR after relock %0d", round_index), value[7:4],
                 4'b0000);

    // One event a channel after the relock, each checked against the model.
    // Amplitudes grow with the channel number, so the energies must too, and
    // the opens are spacing samples apart.
    wait_sample(param($sformatf("after_%0d", round_index)) + spacing * NumChannels + 1000);
    wait_stream_idle(64, 100_000);
    for (int channel = 0; channel < NumChannels; channel++) begin
      events_of(channel, found);
      recent.delete();
      foreach (found[index]) begin
        if (found[index].last_cycle > relock_cycle) recent.push_back(found[index]);
      end
      expect_count($sformatf("channel %0d events after relock %0d", channel, round_index),
                   recent.size(), 1);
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
             "energy of channel %0d (%0d) not above channel %0d (%0d) after relock %0d",
             channel,
             energies[channel],
             channel - 1,
             energies[channel-1],
             round_index
             ));
      end
      if (int'(opens[channel] - opens[0]) < spacing * channel - 4 ||
          int'(opens[channel] - opens[0]) > spacing * channel + 4) begin
        fail($sformatf(
             "channel %0d opens %0d samples after channel 0 after relock %0d, expected %0d",
             channel,
             int'(opens[channel] - opens[0]),
             round_index,
             spacing * channel
             ));
      end
    end
    read_all_groups();
  end
  stop_acquisition();
endtask
