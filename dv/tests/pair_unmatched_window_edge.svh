// Partners that qualify PAIR_WINDOW and PAIR_WINDOW + 1 samples apart, with a
// report point held back by its q + 16 term alone

task automatic test_pair_unmatched_window_edge();
  longint first;
  longint spacing;

  first   = param("first");
  spacing = param("spacing");
  pair_bring_up();
  apb_write(QUAL, qual(4, 4));
  apb_write(ENERGY, energy(1, 0, 6));
  apb_write(VETO, veto(0, 1'b0));
  // CFD_WINDOW 0, the other CFD settings at their reset values
  apb_write(CFD, 32'h0200_0044);
  apb_write(SAT_HOLDOFF, 16);
  apb_write(PAIR(0), pair(0, 5));
  apb_write(PAIR(1), pair(2, 7));
  apb_write(PAIR(2), pair(8, 13));
  apb_write(PAIR(3), pair(10, 15));
  apb_write(PAIR_WINDOW, 15);
  commit_and_wait();
  start_acquisition();

  wait_sample(first + 2 * spacing - 500);
  apb_write(PAIR_WINDOW, 0);
  commit_and_wait();

  wait_sample(first + 3 * spacing + 1000);
  wait_stream_idle(64, 100_000);

  // matched at 15 and 0 samples, alone at 16 and 1
  expect_paired("high gain first", 0, 2, 2, 0, 1);
  expect_paired("high gain first", 5, 1, 1, 1, 2);
  expect_paired("one sample past the window", 2, 3, 0, 0, 0);
  expect_paired("one sample past the window", 7, 3, 0, 0, 0);
  expect_paired("low gain first", 8, 3, 3, 0, 0);
  expect_paired("low gain first", 13, 0, 0, 0, 3);
  expect_paired("low gain first, one sample past", 10, 3, 0, 0, 0);
  expect_paired("low gain first, one sample past", 15, 3, 0, 0, 0);
endtask
