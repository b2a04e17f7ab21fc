// Shared procedure of the veto tests: channel 15 is the CPD of channel 4

localparam int VetoChannel = 4;
localparam int CpdChannel = 15;

task automatic veto_setup(input int window, input bit discard);
  bring_up();
  apb_write(CH_THR(VetoChannel), thr(40, 64));
  apb_write(CH_THR(CpdChannel), thr(40, 64));
  apb_write(CPD_MASK, 32'(1 << CpdChannel));
  apb_write(VETO, veto(window, discard));
  commit_and_wait();
  start_acquisition();
endtask

task automatic veto_action(input int window, input bit discard);
  apb_write(VETO, veto(window, discard));
  apb_write(COMMIT, 1);
endtask

// Pulses at first + k * spacing, flagged for k < 2 and discarded after.
task automatic veto_pairs(input string name);
  event_t found[$];
  logic [31:0] vetoed;
  logic [31:0] flux;
  longint first;
  longint spacing;

  first   = param("first");
  spacing = param("spacing");
  veto_setup(50, 1'b0);
  wait_sample(first + 2 * spacing - 500);
  veto_action(50, 1'b1);
  wait_sample(first + 4 * spacing);
  wait_stream_idle(64, 50_000);

  events_of(VetoChannel, found);
  expect_count($sformatf("%s: channel %0d events", name, VetoChannel), found.size(), 2);
  foreach (found[index]) begin
    expect_flag($sformatf("%s: event %0d VETO", name, index), event_veto(found[index].header),
                1'b1);
  end
  apb_read(FLUX(VetoChannel), flux);
  apb_read(VETOED(VetoChannel), vetoed);
  expect_count($sformatf("%s: FLUX(%0d)", name, VetoChannel), flux, 2);
  expect_count($sformatf("%s: VETOED(%0d)", name, VetoChannel), vetoed, 4);
  events_of(CpdChannel, found);
  expect_count($sformatf("%s: CPD events", name), found.size(), 4);
  foreach (found[index]) begin
    expect_flag($sformatf("%s: CPD event %0d VETO", name, index), event_veto(found[index].header),
                1'b0);
  end
endtask
