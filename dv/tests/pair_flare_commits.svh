// The dual-gain flare with the pairs rewritten by COMMIT under traffic: half
// of them disabled and the other half with the gains named the other way
// round, then back

task automatic pair_flare_map(input bit swapped);
  for (int index = 0; index < NumPairs; index++) apb_write(PAIR(index), 32'h0);
  for (int index = 0; index < NumPairs; index++) begin
    if (!swapped) apb_write(PAIR(index), pair(FlarePairs[index][0], FlarePairs[index][1]));
    else if (index >= NumPairs / 2)
      apb_write(PAIR(index), pair(FlarePairs[index][1], FlarePairs[index][0]));
  end
  apb_write(COMMIT, 1);
endtask

task automatic test_pair_flare_commits();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] merged;
  longint traffic_end;
  bit swapped;

  traffic_end = param("traffic_end");
  bring_up();
  apb_write(PAIR_WINDOW, 15);
  apb_write(ENG_PERIOD, 1);
  pair_flare_map(1'b0);
  wait_commit_done(20_000);
  sink_random(30);
  start_acquisition();

  swapped = 1'b0;
  while (longint'(cycle) < 4 * traffic_end) begin
    swapped = !swapped;
    pair_flare_map(swapped);
    for (int channel = 0; channel < NumChannels; channel++) begin
      read_group(channel, flux, lost, sent, resident);
      apb_read(MERGED(channel), merged);
    end
    wait_cycles(9000);
  end
endtask
