// The stall of spectra_sink_stall, with spectra disabled in the deferred integration

task automatic test_spectra_sink_stall_short();
  bin_maps_t maps;
  channel_counts_t flux[6];
  logic [31:0] value;

  set_stall_limit(2_000_000);
  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  apb_write(IRQ_MASK, IrqAll);
  start_acquisition();
  spectra_enable(1, 16'hFFFF);
  flux_before_boundary(1, flux[1]);

  // stall across boundaries 2 to 4
  wait_sample(param("stall_from"));
  sink_never_ready();
  flux_before_boundary(2, flux[2]);
  flux_before_boundary(3, flux[3]);
  flux_before_boundary(4, flux[4]);
  wait_sample(boundary_sample(4) + 2000);
  apb_read(SPEC_OVERRUNS, value);
  expect_count("SPEC_OVERRUNS with the sink stalled", value[15:0], 2);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SPEC_OVERRUN", value[IrqSpecOverrun], 1'b1);
  expect_flag("irq", irq, 1'b1);
  apb_read(STATUS, value);
  expect_flag("STATUS.SPEC_BUSY during the stalled readout", value[StatusSpecBusy], 1'b1);
  expect_flag("STATUS.SPEC_ACTIVE during the stalled readout", value[StatusSpecActive], 1'b1);
  wait_sample(param("stall_to"));
  sink_always_ready();
  apb_write(IRQ_STATUS, IrqAll);

  // Integration 1 becomes the last once its readout of integration 0 is over
  wait_sample(param("stall_to") + 20_000);
  spectra_disable();
  flux_before_boundary(5, flux[5]);
  wait_spectra(2 * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  check_integration(0, 1, 2, 16'hFFFF, maps, flux[1], flux[2], 1'b0, 16'h0);
  check_integration(1, 2, 5, 16'hFFFF, maps, flux[2], flux[5], 1'b1, 16'h0);
  apb_read(SPEC_OVERRUNS, value);
  expect_count("SPEC_OVERRUNS at the end", value[15:0], 2);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SPEC_OVERRUN after the stall", value[IrqSpecOverrun], 1'b0);
endtask
