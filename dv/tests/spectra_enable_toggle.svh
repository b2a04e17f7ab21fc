// ENABLE going 0 and back to 1 while the first integration waits for its boundary, inside an
// integration and during the last readout of a stop

// Write SPEC_CTRL.ENABLE and commit it, with no wait.
task automatic set_spectra_enable(input bit on);
  apb_write(SPEC_CTRL, on ? SPEC_ENABLE : 32'h0);
  apb_write(COMMIT, 1);
  note($sformatf("SPEC_CTRL.ENABLE %0d from cycle %0d", on, apb_last_cycle + 1));
endtask

task automatic expect_spectra_active(input string what, input bit active);
  logic [31:0] status;
  apb_read(STATUS, status);
  expect_flag({"STATUS.SPEC_ACTIVE ", what}, status[StatusSpecActive], active);
endtask

task automatic test_spectra_enable_toggle();
  localparam longint NearBoundary = 250;
  bin_maps_t maps;
  channel_counts_t flux[7];
  spectrum_t all[$];
  logic [31:0] status;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);
  wait_sample(boundary_sample(1) + 20_000);
  set_spectra_enable(0);
  flux_before_boundary(2, flux[2]);

  // Integration 0 ends spectra at boundary 2. An enable during its readout clears bank 1
  // only, and ENABLE is 0 again before boundary 3, where the clear is done, so the wait ends
  // there.
  wait_sample(boundary_sample(2) + 50);
  set_spectra_enable(1);
  apb_read(STATUS, status);
  expect_flag("STATUS.SPEC_BUSY at the enable after the stop", status[StatusSpecBusy], 1'b1);
  wait_sample(boundary_sample(2) + 375);
  set_spectra_enable(0);
  wait_sample(boundary_sample(3) + 1000);
  expect_spectra_active("after boundary 3", 1'b0);

  // A new enable 1,000 cycles before boundary 4 starts a new clear, which is not done at
  // boundary 4. ENABLE is 0 at boundary 4, and the wait goes on.
  wait_sample(boundary_sample(4) - NearBoundary);
  set_spectra_enable(1);
  wait_sample(boundary_sample(4) - NearBoundary / 2);
  set_spectra_enable(0);
  wait_sample(boundary_sample(4) + 1000);
  expect_spectra_active("after boundary 4", 1'b0);

  // ENABLE is 1 again 1,000 cycles before boundary 5. The clear of the enable that started
  // the wait is done, so integration 1 opens at boundary 5 without a clear of its own.
  flux_before_boundary(5, flux[5]);
  wait_sample(boundary_sample(5) - NearBoundary);
  set_spectra_enable(1);
  wait_sample(boundary_sample(5) + 1000);
  expect_spectra_active("after boundary 5", 1'b1);

  // ENABLE is 0 for a while inside integration 1, which nothing reads, so integration 2
  // follows at boundary 6.
  wait_sample(boundary_sample(5) + 30_000);
  set_spectra_enable(0);
  wait_sample(boundary_sample(5) + 40_000);
  set_spectra_enable(1);
  expect_spectra_active("in integration 1 after ENABLE went 0 and 1", 1'b1);
  flux_before_boundary(6, flux[6]);
  wait_sample(boundary_sample(6) + 1000);
  expect_spectra_active("after boundary 6", 1'b1);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  check_integration(0, 1, 2, 16'hFFFF, maps, flux[1], flux[2], 1'b0, 16'h0);
  check_integration(1, 5, 6, 16'hFFFF, maps, flux[5], flux[6], 1'b0, 16'h0);
  for (int number = 0; number < 2; number++) expect_counts_seen(number);
  spectra_of(-1, all);
  expect_count("spectrum packets in all", all.size(), 2 * NumChannels);
endtask
