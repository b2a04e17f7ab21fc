// Eight dual-gain detectors at 200 kcps each with a random sink, the counters
// read under traffic and an engineering packet in the middle

task automatic test_pair_flare();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] merged;
  longint traffic_end;

  traffic_end = param("traffic_end");
  bring_up();
  apb_write(PAIR(0), pair(0, 4));
  apb_write(PAIR(1), pair(5, 1));
  apb_write(PAIR(2), pair(2, 3));
  apb_write(PAIR(3), pair(7, 6));
  apb_write(PAIR(4), pair(8, 12));
  apb_write(PAIR(5), pair(13, 9));
  apb_write(PAIR(6), pair(10, 11));
  apb_write(PAIR(7), pair(15, 14));
  apb_write(PAIR_WINDOW, 15);
  apb_write(ENG_PERIOD, 1);
  commit_and_wait();
  sink_random(30);
  start_acquisition();

  // each channel's group and MERGED, round after round while pulses arrive
  while (longint'(cycle) < 4 * traffic_end) begin
    for (int channel = 0; channel < NumChannels; channel++) begin
      read_group(channel, flux, lost, sent, resident);
      apb_read(MERGED(channel), merged);
    end
    wait_cycles(2000);
  end
endtask
