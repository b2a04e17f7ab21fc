// REALIGN onto a grid one cycle later in integration 0 and one cycle earlier
// in integration 1

// Move lane 3 to a new skew, then relock. REALIGN acts two cycles after a
// slot-0 edge, where no lane has a marker.
task automatic move_grid(input longint at, input int skew);
  logic [31:0] value;
  wait_sample(at);
  change_lane_skew(3, skew);
  wait_cycles(64);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS.ALIGN_ERROR after the skew change", value[7:4], 4'b1000);
  wait_sample(at + param("realign_delay"));
  wait_cycles(1);
  apb_write(CMD, REALIGN);
  wait_status(StatusLocked, 1'b1, 2_000);
  apb_read(LANE_STATUS, value);
  expect_count("LANE_STATUS after REALIGN", value[7:0], 8'h0f);
  apb_write(IRQ_STATUS, 32'h1 << IrqAlignError);
  measure_lock();
endtask

task automatic test_spectra_realign_moved_grid();
  bin_maps_t maps;
  channel_counts_t flux[4];
  spectrum_t spectrum;
  logic [31:0] status;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  move_grid(param("move_0"), 1);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE after the first relock", status[StatusSpecActive], 1'b1);
  flux_before_boundary(2, flux[2]);
  move_grid(param("move_1"), 0);
  wait_sample(boundary_sample(2) + 60_000);
  spectra_disable();
  flux_before_boundary(3, flux[3]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // Both integrations hold 112,500 sample periods, the short one of each
  // relock among them.
  check_integration(0, 1, 2, 16'hFFFF, maps, flux[1], flux[2], 1'b0, 16'h0);
  check_integration(1, 2, 3, 16'hFFFF, maps, flux[2], flux[3], 1'b0, 16'h0);
  expect_counts_seen(0);
  expect_counts_seen(1);

  // every channel restarts after a relock, so none is live all the way through
  for (int number = 0; number < 2; number++) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (!spectrum_of(channel, number, spectrum)) continue;
      if (spectrum.live >= spectrum.length) begin
        fail($sformatf("integration %0d channel %0d: %0d live samples in %0d across a relock",
                       number, channel, spectrum.live, spectrum.length));
      end
    end
  end
endtask
