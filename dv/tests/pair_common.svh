// Shared steps of the pairing tests

// high and low gain of each detector of the flare tests
localparam int FlarePairs[8][2] = '{
    '{0, 4}, '{5, 1}, '{2, 3}, '{7, 6}, '{8, 12}, '{13, 9}, '{10, 11}, '{15, 14}
};

// Square pulses open on their first sample only with the fast filter off
task automatic pair_bring_up();
  bring_up();
  set_all_thresholds(40, 64);
  apb_write(FILTER, filter(0, 4, 16));
endtask

// One channel's events since the last reset, how many carry PAIRED and
// GAIN_LOW, and MERGED read after FLUX so that both come from one group latch
task automatic expect_paired(input string where, input int channel, input int events,
                             input int paired, input int gain_low, input int merged);
  event_t found[$];
  int paired_seen;
  int low_seen;
  logic [31:0] flux;
  logic [31:0] merged_seen;

  events_of(channel, found);
  paired_seen = 0;
  low_seen = 0;
  foreach (found[index]) begin
    paired_seen += int'(event_paired(found[index].header));
    low_seen += int'(event_gain_low(found[index].header));
  end
  expect_count($sformatf("%s: channel %0d events", where, channel), found.size(), events);
  expect_count($sformatf("%s: channel %0d PAIRED", where, channel), paired_seen, paired);
  expect_count($sformatf("%s: channel %0d GAIN_LOW", where, channel), low_seen, gain_low);
  apb_read(FLUX(channel), flux);
  apb_read(MERGED(channel), merged_seen);
  expect_count($sformatf("%s: MERGED(%0d)", where, channel), merged_seen, merged);
endtask
