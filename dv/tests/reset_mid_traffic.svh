// Reset under traffic with a stalling sink, then traffic again

task automatic test_reset_mid_traffic();
  logic [31:0] value;
  logic [31:0] flux, lost, sent, resident;
  longint unsigned total_flux;

  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
  sink_random(70);

  wait_sample(param("reset_at") - 2000);
  total_flux = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total_flux += flux;
  end
  if (total_flux < 100) fail($sformatf("only %0d events before the reset at 50 kcps", total_flux));
  wait_sample(param("reset_at"));
  reset_dut(40, 2);

  // counters and settings are back at their reset values
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_read(FLUX(channel), value);
    expect_count($sformatf("FLUX(%0d) after reset", channel), value, 0);
    apb_read(SENT(channel), value);
    expect_count($sformatf("SENT(%0d) after reset", channel), value, 0);
  end
  apb_read(CTRL, value);
  expect_count("CTRL after reset", value, 0);

  wait_status(StatusLocked, 1'b1, 2_000);
  wait_status(StatusBufferReady, 1'b1, 6_000);
  set_all_thresholds(40, 64);
  commit_and_wait();
  start_acquisition();
  wait_sample(param("end") - 1000);
  total_flux = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total_flux += flux;
  end
  if (total_flux < 300) fail($sformatf("only %0d events after the reset at 50 kcps", total_flux));
  stop_acquisition();
endtask
