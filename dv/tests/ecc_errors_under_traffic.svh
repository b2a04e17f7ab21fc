// Single and double errors in the event buffer's data, link and free-list words while events flow

task automatic expect_error_counts(input string when, input int single, input int double_errors);
  logic [31:0] value;
  apb_read(ERROR_COUNTS, value);
  expect_count($sformatf("ERROR_COUNTS.SINGLE %s", when), value[7:0], single);
  expect_count($sformatf("ERROR_COUNTS.DOUBLE %s", when), value[15:8], double_errors);
endtask

// The status bit and the line are set, and a clearing write takes both down.
task automatic expect_irq_and_clear(input string when, input int bit_index);
  logic [31:0] value;
  apb_read(IRQ_STATUS, value);
  expect_count($sformatf("IRQ_STATUS %s", when),
               value & ((1 << IrqSingleError) | (1 << IrqDoubleError)), 1 << bit_index);
  expect_flag($sformatf("irq %s", when), irq, 1'b1);
  apb_write(IRQ_STATUS, 32'h1 << bit_index);
  wait_cycles(2);
  expect_flag($sformatf("irq after clearing IRQ_STATUS %s", when), irq, 1'b0);
endtask

// Poll STATUS until the buffer is rebuilt, reading groups in between.
task automatic wait_rebuilt(input string when);
  logic [31:0] status;
  logic [31:0] flux, lost, sent, resident;
  longint unsigned start;
  int index;
  start = cycle;
  index = 0;
  forever begin
    apb_read(STATUS, status);
    if (!status[StatusFlushBusy] && status[StatusBufferReady]) break;
    if (cycle - start > 40_000) begin
      fail($sformatf("buffer not rebuilt 40000 cycles after the %s", when));
      break;
    end
    read_group(index % NumChannels, flux, lost, sent, resident);
    index++;
  end
  note($sformatf("buffer rebuilt %0d cycles after the %s", cycle - start, when));
endtask

// Every event is removed or held: only the held packet's channel may show one resident.
task automatic expect_emptied(input string when);
  logic [31:0] flux, lost, sent, resident;
  longint total;
  total = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total += resident;
  end
  if (total > 1) fail($sformatf("%0d events resident after the %s", total, when));
endtask

task automatic test_ecc_errors_under_traffic();
  logic [31:0] flux, lost, sent, resident;
  logic [31:0] lost_before;
  int releases;

  bring_up();
  set_all_thresholds(40, 64);
  commit_and_wait();
  apb_write(IRQ_MASK, (1 << IrqSingleError) | (1 << IrqDoubleError));
  sink_random(60);
  start_acquisition();
  expect_error_counts("after reset", 0, 0);

  // single-bit errors in a data, a link and a free-list word
  wait_sample(param("single_data"));
  arm_ram_flip(RamData, 1);
  wait_consumed(RamData, 1, 100_000);
  wait_cycles(8);
  expect_error_counts("after a data single error", 1, 0);
  expect_irq_and_clear("after a data single error", IrqSingleError);

  wait_sample(param("single_free"));
  arm_ram_flip(RamFree, 1);
  wait_consumed(RamFree, 1, 100_000);
  wait_cycles(8);
  expect_error_counts("after a free-list single error", 2, 0);
  expect_irq_and_clear("after a free-list single error", IrqSingleError);

  // A link word is read only where a list holds a backlog. The data and link
  // words of one dequeue both hold a single error, which counts two.
  wait_sample(param("single_link_stall"));
  sink_never_ready();
  wait_sample(param("single_link"));
  arm_ram_flip(RamLink, 1);
  arm_ram_flip(RamData, 1);
  sink_random(60);
  wait_consumed(RamLink, 1, 100_000);
  wait_consumed(RamData, 2, 100_000);
  if (ram_consumed_cycle[RamData] > ram_consumed_cycle[RamLink] + 4 ||
      ram_consumed_cycle[RamLink] > ram_consumed_cycle[RamData] + 4) begin
    note($sformatf(
         "the data and link flips were read at cycles %0d and %0d, in two dequeues",
         ram_consumed_cycle[RamData],
         ram_consumed_cycle[RamLink]
         ));
  end
  wait_cycles(8);
  expect_error_counts("after single errors in a data and a link word", 4, 0);
  expect_irq_and_clear("after single errors in a data and a link word", IrqSingleError);
  read_all_groups();

  // A double error in the data word of the lone event of a channel, held in
  // its list behind the stalled sink, loses exactly that event.
  wait_sample(param("data_stall"));
  sink_never_ready();
  wait_sample(param("data_target") + 1000);
  if (ram_write_cycle[RamData] < 4 * param("data_target")) begin
    fail("the lone event was not written to the buffer");
  end
  read_group(int'(param("data_channel")), flux, lost_before, sent, resident);
  flip_last_written(RamData, 2);
  wait_sample(param("data_resume"));
  sink_random(60);
  wait_consumed(RamData, 3, 200_000);
  wait_cycles(8);
  expect_error_counts("after a data double error", 4, 1);
  expect_irq_and_clear("after a data double error", IrqDoubleError);
  wait_stream_idle(64, 100_000);
  read_group(int'(param("data_channel")), flux, lost, sent, resident);
  expect_count("LOST of the channel whose data word failed", lost - lost_before, 1);
  read_all_groups();

  // A double error in a link word, read by the dequeue after one packet
  // leaves the stalled stream, empties every list.
  sink_random(60);
  wait_sample(param("link_stall"));
  sink_never_ready();
  wait_sample(param("link_flip"));
  read_all_groups();
  arm_ram_flip(RamLink, 2);
  releases = 0;
  while (ram_consumed_count[RamLink] < 2 && releases < 8) begin
    sink_release_packets(1);
    wait_cycles(400);
    releases++;
  end
  if (ram_consumed_count[RamLink] < 2) fail("no link word was read after eight packets");
  wait_cycles(FlushQuietCycles + 8);
  expect_error_counts("after a link double error", 4, 2);
  expect_irq_and_clear("after a link double error", IrqDoubleError);
  wait_rebuilt("link double error");
  expect_emptied("link double error");
  sink_random(60);

  // A double error in the free-list word that the lone event of a channel
  // takes, with the sink stalled, empties every list as well.
  wait_sample(param("free_stall"));
  sink_never_ready();
  wait_sample(param("free_arm"));
  read_all_groups();
  arm_ram_flip(RamFree, 2);
  wait_consumed(RamFree, 2, 4 * (param("free_target") - param("free_arm") + 2000));
  wait_cycles(FlushQuietCycles + 8);
  expect_error_counts("after a free-list double error", 4, 3);
  expect_irq_and_clear("after a free-list double error", IrqDoubleError);
  wait_rebuilt("free-list double error");
  expect_emptied("free-list double error");
  sink_random(60);

  // traffic resumes with every count where it was
  wait_sample(param("traffic_d") + 4000);
  read_all_groups();
  wait_sample(param("end") - 500);
  stop_acquisition();
  expect_error_counts("at the end", 4, 3);
  if (irq !== 1'b0) fail("irq set at the end with no error pending");
endtask
