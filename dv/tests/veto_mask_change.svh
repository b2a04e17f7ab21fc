// CPD_MASK commits between the two opens of a veto pair, and a channel that
// joins the mask before its own report

localparam int MaskDetector = 4;
localparam int MaskCpd = 15;
localparam int MaskJoiner = 9;

task automatic mask_commit(input longint sample, input logic [31:0] mask);
  wait_sample(sample);
  apb_write(CPD_MASK, mask);
  apb_write(COMMIT, 1);
endtask

task automatic test_veto_mask_change();
  event_t found[$];
  logic [31:0] vetoed;
  longint first;

  first = param("first");
  bring_up();
  apb_write(VETO, veto(50, 1'b0));
  commit_and_wait();
  start_acquisition();

  // detector first: the mask reaches the CPD open only, and leaves it
  // between the CPD report and the detector report
  mask_commit(first + 19, 32'(1 << MaskCpd));
  mask_commit(first + 250, 32'h0);

  // CPD first: the mask leaves between the opens and returns before the
  // detector report. The return must act after M(q) + 22 of the detector
  // open, which is about sample first + 2012 here, or the CPD open counts.
  mask_commit(first + 1000, 32'(1 << MaskCpd));
  mask_commit(first + 1998, 32'h0);
  mask_commit(first + 2020, 32'(1 << MaskCpd));

  // channel 9 joins the mask after its open, in the window of a CPD open
  mask_commit(first + 3100, 32'(1 << MaskCpd | 1 << MaskJoiner));

  wait_sample(first + 4500);
  wait_stream_idle(64, 50_000);

  events_of(MaskDetector, found);
  expect_count("detector events", found.size(), 2);
  if (found.size() == 2) begin
    expect_flag("detector event with the CPD open later VETO", event_veto(found[0].header), 1'b1);
    expect_flag("detector event with the CPD open earlier VETO", event_veto(found[1].header), 1'b0);
  end
  apb_read(VETOED(MaskDetector), vetoed);
  expect_count("VETOED(4)", vetoed, 1);

  events_of(MaskJoiner, found);
  expect_count("channel 9 events", found.size(), 1);
  if (found.size() == 1) expect_flag("channel 9 VETO", event_veto(found[0].header), 1'b0);
  apb_read(VETOED(MaskJoiner), vetoed);
  expect_count("VETOED(9)", vetoed, 0);

  events_of(MaskCpd, found);
  expect_count("CPD events", found.size(), 3);
  foreach (found[index]) begin
    expect_flag($sformatf("CPD event %0d VETO", index), event_veto(found[index].header), 1'b0);
  end
endtask
