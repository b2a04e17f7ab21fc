// UTC, burst and PPS packets and TIME_NOW in every cycle around three
// relocks whose last old period lasts one, three and one cycles

localparam int RelockUtcStrobes = 16;
localparam int RelockBurstPulses = 12;

// The time stimuli of one relock. REALIGN acts at edge `act`, UTC strobes
// run from act - 3 on every edge, burst triggers from act - 2, the PPS edge
// and the TIME_NOW read aim at the last old period.
task automatic relock_time_stimuli(input int index, input longint act);
  fork
    begin
      apb_write_done_at(CMD, REALIGN, act - 1);
      time_now_of_edge(param($sformatf("now_%0d", index)));
      wait_cycles(40);
      time_now_of_edge(longint'(cycle) + 12);
    end
    begin
      wait_past_edge(act - 5);
      u_time.utc_train(RelockUtcStrobes, 32'h5e00_0000 + 32'h100 * index);
    end
    begin
      longint unsigned first_edge;
      wait_past_edge(act - 4);
      burst_pulses(RelockBurstPulses, 8'(16 * index), 4'(index), 2'(index), 4'hf, first_edge);
      if (first_edge != act - 2) begin
        fail($sformatf("round %0d: burst triggers from edge %0d, meant for %0d", index, first_edge,
                       act - 2));
      end
    end
    begin
      wait_past_edge(param($sformatf("pps_%0d", index)) - 2);
      u_time.pps_pulse(8);
      if (u_time.last_pps_edge != param($sformatf("pps_%0d", index))) begin
        fail($sformatf("round %0d: PPS edge at %0d, meant for %0d", index, u_time.last_pps_edge,
                       param($sformatf("pps_%0d", index))));
      end
    end
  join
  if (u_time.last_utc_edge != act - 3 + RelockUtcStrobes - 1) begin
    fail($sformatf("round %0d: last UTC strobe at edge %0d, meant for %0d", index,
                   u_time.last_utc_edge, act - 3 + RelockUtcStrobes - 1));
  end
endtask

task automatic test_realign_utc_phases();
  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  apb_write(CTRL, ACQ_EN | BURST_EN);

  for (int index = 0; index < int'(param("rounds")); index++) begin
    phase_slip(index);
    relock_time_stimuli(index, param($sformatf("act_%0d", index)));
    expect_relocked(index);
  end
  wait_sample(param("samples") - 300);
endtask
