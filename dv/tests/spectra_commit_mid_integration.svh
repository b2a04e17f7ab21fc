// Lane settings, a bin map and the mask committed in the middle of the two integrations

task automatic test_spectra_commit_mid_integration();
  bin_maps_t maps[2];
  channel_counts_t flux[4];
  logic [15:0] all_but_12;

  all_but_12 = 16'hEFFF;
  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps[0]);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  // In integration 0, channel 5 gets a new threshold and channel 9 a new
  // rise, channel 6 is written its own value, and the bin map of channel 2
  // and the mask change. Only channels 5 and 9 take a changed set.
  wait_sample(param("first_commit"));
  apb_write(CH_THR(5), thr(40, 72));
  apb_write(CH_SHAPE(9), shape(30, 16, 0));
  apb_write(CH_THR(6), thr(40, 64));
  maps[1] = maps[0];
  maps[1][2] = spec_bins(4000, 5);
  set_spectrum_bins(2, 4000, 5);
  apb_write(SPEC_MASK, 32'(all_but_12));
  commit_and_wait();
  flux_before_boundary(2, flux[2]);

  // In integration 1 the disable is committed with no lane change, and then a
  // new ENERGY_SHIFT reaches every channel.
  wait_sample(boundary_sample(2) + 20_000);
  spectra_disable();
  wait_sample(param("second_commit"));
  apb_write(ENERGY, energy(40, 8, 5));
  commit_and_wait();
  flux_before_boundary(3, flux[3]);
  wait_spectra(2 * NumChannels - 1, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // integration 0 keeps the mask and map of its opening, and integration 1
  // has the new ones
  check_integration(0, 1, 2, 16'hFFFF, maps[0], flux[1], flux[2], 1'b0, 16'h0220);
  check_integration(1, 2, 3, all_but_12, maps[1], flux[2], flux[3], 1'b0, all_but_12);
  expect_counts_seen(0);
  expect_counts_seen(1);
endtask
