// Saturated events reported long after their open keep the verdict of the
// veto window around the open

task automatic test_veto_long_event();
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

  // flag mode: the first vetoed, the second not; discard mode: the third
  // gone, the fourth sent without VETO
  events_of(VetoChannel, found);
  expect_count("saturated events sent", found.size(), 3);
  if (found.size() == 3) begin
    expect_flag("event 0 VETO", event_veto(found[0].header), 1'b1);
    expect_flag("event 1 VETO", event_veto(found[1].header), 1'b0);
    expect_flag("event 3 VETO", event_veto(found[2].header), 1'b0);
    foreach (found[index]) begin
      expect_count($sformatf("event %0d class", index), event_class_of(found[index].header),
                   CLASS_SATURATED);
    end
  end
  apb_read(FLUX(VetoChannel), flux);
  apb_read(VETOED(VetoChannel), vetoed);
  expect_count("FLUX(4)", flux, 3);
  expect_count("VETOED(4)", vetoed, 2);
endtask
