// The kept report carries its own veto verdict, flagged or discarded, and the
// absorbed report's verdict is not used

task automatic test_pair_veto();
  logic [31:0] vetoed;
  logic [31:0] flux;
  int vetoed_expected[int];
  int absorbed_of[6] = '{5, 9, 0, 5, 0, 8};
  int kept_of[6] = '{4, 8, 1, 4, 1, 9};

  pair_bring_up();
  apb_write(SAT_HOLDOFF, 16);
  apb_write(CPD_MASK, 32'(1 << 15));
  apb_write(VETO, veto(10, 1'b0));
  apb_write(PAIR(0), pair(4, 5));
  apb_write(PAIR(1), pair(8, 9));
  apb_write(PAIR(2), pair(0, 1));
  apb_write(PAIR_WINDOW, 15);
  commit_and_wait();
  start_acquisition();

  // Group reads back to back while each round's reports pass the stage, so
  // that some latch falls within a few cycles of a MERGED or VETOED step
  for (int round_index = 0; round_index < 6; round_index++) begin
    longint start;
    start = param("first") + round_index * param("spacing");
    if (round_index == param("discard_from")) begin
      wait_sample(start - 300);
      apb_write(VETO, veto(10, 1'b1));
      commit_and_wait();
    end
    wait_sample(start + 40);
    wait_cycles(4 * round_index);
    repeat (10) begin
      apb_read(FLUX(absorbed_of[round_index]), flux);
      apb_read(MERGED(absorbed_of[round_index]), vetoed);
      apb_read(FLUX(kept_of[round_index]), flux);
      apb_read(VETOED(kept_of[round_index]), vetoed);
    end
  end
  wait_sample(param("first") + 7 * param("spacing"));
  wait_stream_idle(64, 100_000);

  // flag: both vetoed (4 kept), low gain 9 vetoed and absorbed, low gain 1
  // vetoed and kept; discard: 4 kept and discarded, high gain 0 vetoed and
  // absorbed, low gain 9 kept and discarded
  expect_paired("veto", 4, 1, 1, 0, 0);
  expect_paired("veto", 5, 0, 0, 0, 2);
  expect_paired("veto", 8, 1, 1, 0, 1);
  expect_paired("veto", 9, 0, 0, 0, 1);
  expect_paired("veto", 0, 0, 0, 0, 2);
  expect_paired("veto", 1, 2, 2, 2, 0);
  expect_paired("veto", 15, 6, 0, 0, 0);
  vetoed_expected = '{4: 2, 5: 0, 8: 0, 9: 1, 0: 0, 1: 1, 15: 0};
  foreach (vetoed_expected[channel]) begin
    apb_read(FLUX(channel), flux);
    apb_read(VETOED(channel), vetoed);
    expect_count($sformatf("VETOED(%0d)", channel), vetoed, vetoed_expected[channel]);
  end
endtask
