// Disable with the last spectrum still sent, and an enable during that readout

task automatic test_spectra_enable_disable();
  bin_maps_t maps;
  channel_counts_t flux[5];
  spectrum_t all[$];
  logic [31:0] status;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE before the enable", status[StatusSpecActive], 1'b0);
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  // a disable in the middle of integration 0 ends it at boundary 2
  wait_sample(boundary_sample(1) + 50_000);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE in integration 0", status[StatusSpecActive], 1'b1);
  spectra_disable();
  flux_before_boundary(2, flux[2]);

  // The enable comes while bank 0 is read out. It clears bank 1 only, and the
  // next integration opens at boundary 3, the first one 2,052 cycles after it.
  wait_spectra(2, 20_000);
  spectra_enable(1, 16'hFFFF);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_BUSY during the last readout", status[StatusSpecBusy], 1'b1);
  wait_spectra(NumChannels, 20_000);
  wait_sample(boundary_sample(2) + SpecSamplesPerMs / 2);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE between the integrations", status[StatusSpecActive], 1'b0);
  flux_before_boundary(3, flux[3]);
  wait_sample(boundary_sample(3) + 20_000);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE in integration 1", status[StatusSpecActive], 1'b1);
  spectra_disable();
  flux_before_boundary(4, flux[4]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  check_integration(0, 1, 2, 16'hFFFF, maps, flux[1], flux[2], 1'b0, 16'h0);
  check_integration(1, 3, 4, 16'hFFFF, maps, flux[3], flux[4], 1'b0, 16'h0);
  expect_counts_seen(0);
  expect_counts_seen(1);
  spectra_of(-1, all);
  expect_count("spectrum packets in all", all.size(), 2 * NumChannels);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_ACTIVE after the last disable", status[StatusSpecActive], 1'b0);
endtask
