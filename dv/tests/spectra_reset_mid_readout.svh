// Reset alone in the middle of a readout, an access and pulses as it ends,
// then a clean integration

task automatic test_spectra_reset_mid_readout();
  bin_maps_t maps;
  channel_counts_t flux[3];
  spectrum_t all[$];
  logic [31:0] value;
  logic slverr;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);

  // Integration 0 runs from boundary 1 to 2. The reset comes while its
  // readout is under way.
  wait_sample(param("reset_at") - 1);
  spectra_of(-1, all);
  if (all.size() == 0 || all.size() >= NumChannels) begin
    fail($sformatf("%0d spectrum packets before the reset, which must fall in the readout",
                   all.size()));
  end
  reset_dut(8, 0);

  // a write in the first cycle after reset, as the pulses on every channel arrive
  apb_write_status(SPEC_MASK, 32'h0000_5A5A, 4'hf, 3'b000, slverr);
  expect_flag("PSLVERR on the first write after reset", slverr, 1'b0);
  if (apb_setup_cycle != last_reset_release + 1) begin
    fail($sformatf("setup phase at edge %0d, meant for %0d", apb_setup_cycle,
                   last_reset_release + 1));
  end
  apb_read(SPEC_MASK, value);
  expect_count("SPEC_MASK written in the first cycle after reset", value, 32'h5A5A);
  apb_read(SPEC_CTRL, value);
  expect_count("SPEC_CTRL after reset", value, 0);
  apb_read(STATUS, value);
  expect_flag("STATUS.SPEC_ACTIVE after reset", value[StatusSpecActive], 1'b0);
  expect_flag("STATUS.SPEC_BUSY after reset", value[StatusSpecBusy], 1'b0);
  apb_read(SPEC_OVERRUNS, value);
  expect_count("SPEC_OVERRUNS after reset", value, 0);
  apb_read(SPEC_ERRORS, value);
  expect_count("SPEC_ERRORS after reset", value, 0);

  // The first lock after reset starts a new millisecond grid. Enabling again
  // clears both banks, so the half-read bank leaves nothing behind.
  wait_status(StatusLocked, 1'b1, 2_000);
  measure_lock();
  wait_status(StatusBufferReady, 1'b1, 6_000);
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);
  wait_sample(boundary_sample(1) + 20_000);
  spectra_disable();
  flux_before_boundary(2, flux[2]);
  wait_spectra(NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  spectra_of(-1, all);
  expect_count("spectrum packets after the reset", all.size(), NumChannels);
  check_integration(0, 1, 2, 16'hFFFF, maps, flux[1], flux[2], 1'b0, 16'h0);
  expect_counts_seen(0);
endtask
