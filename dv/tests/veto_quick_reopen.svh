// Second events that open 1 to 3 samples after the first event's report, with
// the CPD open before the first event or with the second

localparam int QuickCpd = 15;
localparam int QuickReportDelay = 48;
localparam int QuickDetectors[6] = '{1, 3, 4, 6, 9, 14};

task automatic test_veto_quick_reopen();
  event_t found[$];
  logic [31:0] vetoed;
  logic [23:0] gap;
  int groups;
  bit cpd_first;

  groups = int'(param("groups"));
  bring_up();
  apb_write(QUAL, qual(1, 1));
  apb_write(NORMAL_DEADTIME, 16);
  apb_write(ENERGY, energy(40, 8, 6));
  apb_write(VETO, veto(2, 1'b0));
  apb_write(CPD_MASK, 32'(1 << QuickCpd));
  // With a fraction of 3/8, b of each square pulse steps from -4 to +4 times
  // its height 5 samples after the open, so noise cannot move the crossing
  // and the event times lie exactly as far apart as the opens.
  apb_write(CFD, cfd(4, 3, 16, 512));
  commit_and_wait();
  start_acquisition();

  wait_sample(param("first") + groups * param("spacing") + 500);
  wait_stream_idle(64, 50_000);

  foreach (QuickDetectors[index]) begin
    cpd_first = index < 3;
    events_of(QuickDetectors[index], found);
    expect_count($sformatf("channel %0d events", QuickDetectors[index]), found.size(), 2);
    if (found.size() == 2) begin
      // the second open must fall just after the first report, or the case is missed
      expect_flag($sformatf("channel %0d first event NO_CFD", QuickDetectors[index]),
                  event_no_cfd(found[0].header), 1'b0);
      gap = event_ptime(found[1].body) - event_ptime(found[0].body);
      expect_count($sformatf("channel %0d open spacing", QuickDetectors[index]), gap,
                   QuickReportDelay + 1 + index % 3);
      expect_flag($sformatf("channel %0d first event VETO", QuickDetectors[index]), event_veto(
                  found[0].header), cpd_first);
      expect_flag($sformatf("channel %0d second event VETO", QuickDetectors[index]), event_veto(
                  found[1].header), !cpd_first);
    end
    apb_read(VETOED(QuickDetectors[index]), vetoed);
    expect_count($sformatf("VETOED(%0d)", QuickDetectors[index]), vetoed, 1);
  end

  events_of(QuickCpd, found);
  expect_count("CPD events", found.size(), groups);
  foreach (found[index]) begin
    expect_flag($sformatf("CPD event %0d VETO", index), event_veto(found[index].header), 1'b0);
  end
endtask
