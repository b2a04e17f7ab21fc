// Group reads of every channel while events flow and the sink stalls

task automatic test_group_read_under_traffic();
  logic [31:0] flux, lost, sent, resident;
  longint unsigned total_flux;
  longint last_read;

  bring_up();
  set_all_thresholds(40, 64);
  apb_write(LINK_BUDGET, 900);
  commit_and_wait();
  start_acquisition();
  sink_random(60);

  // Random backpressure for the first half, then long stalls. The group
  // checks run inside read_group.
  wait_sample(FirstTrafficSample);
  last_read = 4 * (param("end") - 2000);
  while (longint'(cycle) < last_read) begin
    if (longint'(cycle) > last_read / 2 && !u_sink.stalling()) begin
      sink_stalls(2000, 500);
    end
    for (int channel = 0; channel < NumChannels; channel++) begin
      read_group(channel, flux, lost, sent, resident);
      wait_cycles(37 + 11 * channel);
    end
  end
  stop_acquisition();

  // the reads must have met real traffic
  total_flux = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total_flux += flux;
  end
  if (total_flux < 500) begin
    fail($sformatf("only %0d events in a run at 100 kcps a channel", total_flux));
  end
endtask
