// Burst triggers with BURST_EN set and clear, in the cycle of a carry, of a
// PPS edge and of a UTC strobe, and while the time packet FIFO is full

localparam int BurstFifoDepth = 32;
localparam int BurstFillStrobes = BurstFifoDepth - 2;

// A PPS edge, a UTC strobe and a trigger that the design samples at one edge
task automatic burst_with_pps_utc(input logic [7:0] number, input logic [31:0] word);
  longint unsigned trigger_edge;
  fork
    pps_pulse(4);
    utc_send(word);
    burst_pulses(1, number, 4'd3, 2'd1, 4'b0110, trigger_edge);
  join
  if (u_time.last_pps_edge != trigger_edge || u_time.last_utc_edge != trigger_edge) begin
    fail($sformatf("PPS at %0d, UTC at %0d and trigger at %0d, meant for one edge",
                   u_time.last_pps_edge, u_time.last_utc_edge, trigger_edge));
  end
endtask

task automatic test_burst_packet_fifo_full();
  longint unsigned edge_index;
  longint unsigned triggers;
  longint unsigned queued;
  logic [31:0] value;
  int bursts[$];
  logic [7:0] numbers[$];

  bring_up();
  wait_sample(1500);
  triggers = 0;
  queued = 0;

  // counted and not queued while BURST_EN is clear
  burst_pulses(1, 8'h01, 4'd0, 2'd0, 4'b0011, edge_index);
  triggers += 1;
  wait_cycles(40);

  // four triggers in a row, one of them in the first cycle of the sample
  // period that a TIME_SET loads, which also queues a carry packet
  apb_write(CTRL, BURST_EN);
  apb_write(TIME_LOAD_HI, 32'h00_0042);
  apb_write(TIME_LOAD_LO, 32'hFF_F000);
  wait_status(StatusStopped, 1'b1, 2_000);
  apb_write(CMD, TIME_SET);
  burst_pulses(4, 8'h10, 4'd9, 2'd3, 4'b1111, edge_index);
  triggers += 4;
  queued += 4;
  numbers = '{8'h10, 8'h11, 8'h12, 8'h13};
  wait_cycles(40);

  apb_write(CTRL, ACQ_EN | BURST_EN);
  wait_cycles(40);
  burst_with_pps_utc(8'h20, 32'h5a5a_0001);
  triggers += 1;
  queued += 1;
  numbers.push_back(8'h20);
  wait_stream_idle(64, 10_000);

  // 30 UTC packets and the PPS and UTC packets of the next trigger's cycle
  // fill the 32 places, so that trigger and the one after it are dropped
  sink_never_ready();
  for (int index = 0; index < BurstFillStrobes; index++) begin
    utc_send(32'h7700_0000 + 32'(index));
    wait_cycles(1);
  end
  burst_with_pps_utc(8'h30, 32'h5a5a_0002);
  wait_cycles(8);
  burst_pulses(1, 8'h31, 4'd1, 2'd2, 4'b1000, edge_index);
  triggers += 2;
  // BURST_EN clear: counted, neither queued nor dropped
  apb_write(CTRL, ACQ_EN);
  wait_cycles(8);
  burst_pulses(1, 8'h32, 4'd1, 2'd2, 4'b1000, edge_index);
  triggers += 1;
  wait_cycles(64);

  apb_read(ERROR_COUNTS, value);
  expect_count("ERROR_COUNTS.TIME_DROPS", value[23:16], 2);
  apb_read(BURST_COUNT, value);
  expect_count("BURST_COUNT", value, triggers);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.BURST", value[IrqBurst], 1'b1);
  expect_flag("IRQ_STATUS.TIME_FIFO_DROP", value[IrqTimeFifoDrop], 1'b1);
  apb_write(IRQ_STATUS, 32'h1 << IrqBurst);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.BURST after its clear", value[IrqBurst], 1'b0);

  // the FIFO drains, and a trigger under traffic is queued again
  sink_always_ready();
  wait_stream_idle(64, 20_000);
  apb_write(CTRL, ACQ_EN | BURST_EN);
  sink_random(60);
  wait_sample(FirstTrafficSample + 3000);
  burst_pulses(1, 8'h40, 4'd5, 2'd0, 4'b0101, edge_index);
  triggers += 1;
  queued += 1;
  numbers.push_back(8'h40);
  wait_sample(param("end"));
  stop_acquisition();
  wait_stream_idle(256, 100_000);
  apb_read(BURST_COUNT, value);
  expect_count("BURST_COUNT at the end", value, triggers);

  // the packets of the triggers that found BURST_EN set and a free place
  packets_of_type(PACKET_BURST, bursts);
  expect_count("burst packets", bursts.size(), queued);
  foreach (bursts[index]) begin
    if (index >= numbers.size()) break;
    expect_count($sformatf("burst packet %0d number", index), packet_word(bursts[index], 2) & 32'hFF,
                 numbers[index]);
  end
endtask
