// One normal pulse on each channel

task automatic test_normal_each_channel();
  event_t found[$];
  logic [31:0] value;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_THR(channel), thr(40, 64));
    apb_write(CH_MODE(channel), BASELINE_SUB);
  end
  apb_write(NORMAL_DEADTIME, 450);
  commit_and_wait();
  start_acquisition();

  wait_sample(param("last_pulse") + 1000);
  wait_stream_idle(64, 100_000);

  // The baseline sits on the 1000-count pedestal, and the channel was live
  // for most of the run.
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_read(BASELINE(channel), value);
    if (int'($signed(value[15:0])) < 995 || int'($signed(value[15:0])) > 1005) begin
      fail($sformatf(
           "BASELINE(%0d) reads %0d on a 1000-count pedestal", channel, $signed(value[15:0])));
    end
    apb_read(LIVE(channel), value);
    if (value < 32'(param("last_pulse") - FirstTrafficSample)) begin
      fail($sformatf("LIVE(%0d) only %0d samples", channel, value));
    end
  end

  // energies and times come from the model, class and count from Table 1
  for (int channel = 0; channel < NumChannels; channel++) begin
    events_of(channel, found);
    expect_count($sformatf("channel %0d events", channel), found.size(), 1);
    foreach (found[index]) begin
      expect_count($sformatf("channel %0d class", channel), event_class_of(found[index].header),
                   CLASS_NORMAL);
      expect_flag($sformatf("channel %0d PILED_UP", channel), event_piled_up(found[index].header),
                  1'b0);
    end
  end
endtask
