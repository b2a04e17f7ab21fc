// The first valid sample after a relock needs no re-arm for the pile-up
// rule, also on a channel that the REALIGN leaves without an invalid sample,
// and a later valid gap re-arms nothing

task automatic test_realign_pileup_rearm();
  logic [31:0] value;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1050, 1100));
  end
  apb_write(FILTER, filter(0, 4, 16));
  apb_write(QUAL, qual(4, 12));
  // The flat-top sample comes before the invalid samples, so the energies
  // take no restarted history, and the guard carries the window past them.
  apb_write(ENERGY, energy(4, 40, 6));
  commit_and_wait();
  start_acquisition();

  // REALIGN acting in M(k), while every square is above THR_HI
  apb_write_done_at(CMD, REALIGN, param("act") - 1);
  expect_relocked(0);
  wait_sample(param("relock") + 600);
  for (int channel = 0; channel < NumChannels; channel++) apb_read(PILEUP(channel), value);

  // a valid gap of lane 0 inside the pile-up windows of its channels' events
  wait_past_edge(param("gap_at") - 40);
  lane_gap(0, param("gap_at"), param("gap_cycles"));
  wait_sample(param("gap") + 600);
  for (int channel = 0; channel < NumChannels; channel++) apb_read(PILEUP(channel), value);
  wait_sample(param("samples") - 300);
endtask
