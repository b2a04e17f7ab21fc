// The burst of quad_burst taken as a snapshot candidate by every instance:
// each records two channels around the trigger pulse on a tap of its own, and
// sends both packets after its burst packet

task automatic arm_snapshots(input int index);
  inst_write(index, SNAP_CAPTURE(0), snap_capture(index, 1'b1));
  inst_write(index, SNAP_CAPTURE(1), snap_capture(15 - index, 1'b1));
  inst_write(index, SNAP_CTRL, snap_ctrl(SnapSingle, index, 1'b1));
  inst_write(index, SNAP_PRE, 32'(param("snap_pre")));
  inst_write(index, SNAP_LENGTH, 32'(param("snap_length")));
  inst_write(index, COMMIT, 1);
  inst_write(index, CMD, SNAP_ARM);
endtask

// A waveform packet must come from the burst source with the tap of its instance.
function automatic void count_snapshot(input logic [31:0] words[$], inout int waves,
                                       inout int bursts);
  if (words.size() == 0) return;
  if (is_burst_packet(words[0])) bursts++;
  if (is_wave_packet(words[0])) begin
    waves++;
    if (wave_source(words[0]) != 2) begin
      fail($sformatf("waveform packet of source %0d", wave_source(words[0])));
    end
  end
endfunction

task automatic expect_burst_records(input int index);
  int waves;
  int bursts;
  logic [31:0] value;
  waves = 0;
  bursts = 0;
  case (index)
    0: foreach (g_inst[0].u_sink.received[packet])
      count_snapshot(g_inst[0].u_sink.received[packet].words, waves, bursts);
    1: foreach (g_inst[1].u_sink.received[packet])
      count_snapshot(g_inst[1].u_sink.received[packet].words, waves, bursts);
    2: foreach (g_inst[2].u_sink.received[packet])
      count_snapshot(g_inst[2].u_sink.received[packet].words, waves, bursts);
    default: foreach (g_inst[3].u_sink.received[packet])
      count_snapshot(g_inst[3].u_sink.received[packet].words, waves, bursts);
  endcase
  if (bursts != 1 || waves != 2) begin
    fail($sformatf("instance %0d: %0d burst and %0d waveform packets, expected 1 and 2", index,
                   bursts, waves));
  end
  inst_read(index, SNAP_CAPTURES, value);
  if (value != 1) fail($sformatf("instance %0d: SNAP_CAPTURES %0d, expected 1", index, value));
endtask

task automatic test_quad_snap_burst();
  start_run();
  wait_until(param("snap_arm_at"));
  fork
    arm_snapshots(0);
    arm_snapshots(1);
    arm_snapshots(2);
    arm_snapshots(3);
  join
  fork
    pps_pulse_at(param("pps_at"), 100);
    send_utc_words();
  join
  wait_until(param("run_end"));
  wait_streams_idle(256, 40_000);
  for (int index = 0; index < NumInstances; index++) expect_burst_records(index);
  read_block_state();
endtask
