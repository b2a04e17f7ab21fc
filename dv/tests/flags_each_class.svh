// PILED_UP, FORCED and VETO on the classes the other tests leave out:
// a piled-up ULTRAWIDE event, a piled-up SATURATED event closed at
// MAX_DURATION, a vetoed ULTRAWIDE event and a kept low gain that saturated

localparam int FlagsUltrawideChannel = 1;
localparam int FlagsSaturatedChannel = 2;
localparam int FlagsVetoChannel = 5;
localparam int FlagsCpdChannel = 15;
localparam int FlagsHighGain = 8;
localparam int FlagsLowGain = 9;

task automatic expect_event(input string what, input event_t found, input logic [1:0] event_class,
                            input bit piled_up, input bit forced, input bit vetoed);
  expect_count({what, " class"}, event_class_of(found.header), event_class);
  expect_flag({what, " PILED_UP"}, event_piled_up(found.header), piled_up);
  expect_flag({what, " FORCED"}, event_forced(found.header), forced);
  expect_flag({what, " VETO"}, event_veto(found.header), vetoed);
endtask

task automatic test_flags_each_class();
  event_t found[$];

  // SAT_HOLDOFF stays at 7875, so a saturated event is always closed by force
  bring_up();
  apb_write(MAX_DURATION, param("max_duration"));
  apb_write(CPD_MASK, 32'(1 << FlagsCpdChannel));
  apb_write(VETO, veto(50, 1'b0));
  apb_write(PAIR(0), pair(FlagsHighGain, FlagsLowGain));
  commit_and_wait();
  start_acquisition();

  wait_sample(param("end") - 100);
  wait_stream_idle(64, 100_000);

  events_of(FlagsUltrawideChannel, found);
  expect_count("piled-up ultrawide channel events", found.size(), 2);
  if (found.size() == 2) begin
    expect_event("first event", found[0], CLASS_NORMAL, 1'b0, 1'b0, 1'b0);
    expect_event("long pulse", found[1], CLASS_ULTRAWIDE, 1'b1, 1'b0, 1'b0);
  end

  events_of(FlagsSaturatedChannel, found);
  expect_count("piled-up saturated channel events", found.size(), 2);
  if (found.size() == 2) begin
    expect_event("first event", found[0], CLASS_NORMAL, 1'b0, 1'b0, 1'b0);
    expect_event("clipped pulse", found[1], CLASS_SATURATED, 1'b1, 1'b1, 1'b0);
  end

  events_of(FlagsVetoChannel, found);
  expect_count("vetoed ultrawide channel events", found.size(), 1);
  if (found.size() == 1) expect_event("long pulse", found[0], CLASS_ULTRAWIDE, 1'b0, 1'b0, 1'b1);

  events_of(FlagsHighGain, found);
  expect_count("high-gain events", found.size(), 0);
  events_of(FlagsLowGain, found);
  expect_count("low-gain events", found.size(), 1);
  if (found.size() == 1) begin
    expect_event("clipped pair", found[0], CLASS_SATURATED, 1'b0, 1'b1, 1'b0);
    expect_flag("clipped pair PAIRED", event_paired(found[0].header), 1'b1);
    expect_flag("clipped pair GAIN_LOW", event_gain_low(found[0].header), 1'b1);
  end
endtask
