// Reset released at each cycle phase, with lane skews that change before the first lock

// Skew change of each round after the reset release: lane, new skew, and the
// edges after the release at which the lane takes it. A change at the first
// edge comes before any marker counts toward the lock. The last comes after
// lane 3's first marker, so lane 3 keeps its old phase and reports an
// alignment error.
localparam int LockChangeLane[4] = '{-1, 1, 3, 3};
localparam int LockChangeSkew[4] = '{0, 0, 1, 0};
localparam int LockChangeDelay[4] = '{0, 0, 0, 2};
localparam logic [3:0] LockAlignErrors[4] = '{4'b0000, 4'b0000, 4'b0000, 4'b1000};

task automatic test_frame_lock_phase();
  event_t found[$];
  longint round_length;
  logic [31:0] value;
  logic [15:0] energies[NumChannels];
  logic [23:0] opens[NumChannels];

  round_length = param("round_length");
  for (int phase = 0; phase < 4; phase++) begin
    if (phase > 0) wait_sample(phase * round_length);
    reset_dut(16, phase);
    if (LockChangeLane[phase] >= 0) begin
      if (LockChangeDelay[phase] > 0) wait_cycles(LockChangeDelay[phase]);
      change_lane_skew(LockChangeLane[phase], LockChangeSkew[phase]);
    end
    wait_status(StatusLocked, 1'b1, 2_000);
    wait_status(StatusBufferReady, 1'b1, 6_000);
    note($sformatf("reset released at phase %0d", phase));
    apb_read(LANE_STATUS, value);
    expect_count($sformatf("phase %0d: LANE_STATUS.ALIGN_ERROR after lock", phase), value[7:4],
                 LockAlignErrors[phase]);
    commit_and_wait();
    start_acquisition();
    wait_sample(phase * round_length + round_length - 1000);
    wait_stream_idle(64, 100_000);

    // The model checks every event. On lanes that keep their phase the
    // amplitudes grow with the channel number, so the energies must too, and
    // the opens are 400 samples apart.
    if (LockAlignErrors[phase] == 0) begin
      for (int channel = 0; channel < NumChannels; channel++) begin
        events_of(channel, found);
        expect_count($sformatf("phase %0d channel %0d events", phase, channel), found.size(), 1);
        if (found.size() == 1) begin
          energies[channel] = event_payload(found[0].header) [15:0];
          opens[channel] = event_ptime(found[0].body);
        end else begin
          energies[channel] = '0;
          opens[channel] = '0;
        end
      end
      for (int channel = 1; channel < NumChannels; channel++) begin
        if (energies[channel] <= energies[channel-1]) begin
          fail($sformatf(
               "phase %0d: energy of channel %0d (%0d) not above channel %0d (%0d)",
               phase,
               channel,
               energies[channel],
               channel - 1,
               energies[channel-1]
               ));
        end
        if (int'(opens[channel] - opens[0]) < 400 * channel - 4 ||
            int'(opens[channel] - opens[0]) > 400 * channel + 4) begin
          fail($sformatf(
               "phase %0d: channel %0d opens %0d samples after channel 0, expected %0d",
               phase,
               channel,
               int'(opens[channel] - opens[0]),
               400 * channel
               ));
        end
      end
    end
    read_all_groups();
  end
endtask
