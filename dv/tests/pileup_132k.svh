// One line at 132 kcps on channels 0 to 7 and at 18 kcps on 8 to 15; the
// widths are fitted after the run

task automatic test_pileup_132k();
  logic [31:0] flux, lost, sent, resident;
  longint span;
  longint rate;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(NORMAL_DEADTIME, 450);
  commit_and_wait();
  start_acquisition();
  wait_sample(param("traffic_end") + 1000);
  stop_acquisition();
  wait_stream_idle(256, 100_000);

  // both rates must have produced events for the fit, at least a third of
  // the pulses offered
  span = param("traffic_end") - FirstTrafficSample;
  for (int channel = 0; channel < NumChannels; channel++) begin
    rate = channel < 8 ? 132_000 : 18_000;
    read_group(channel, flux, lost, sent, resident);
    if (longint'(flux) < span * rate / 112_500_000 / 3) begin
      fail($sformatf("FLUX(%0d) only %0d at %0d cps", channel, flux, rate));
    end
  end
endtask
