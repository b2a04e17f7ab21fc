// The buffer filled behind a stalled sink: twelve channels run into the
// reserve of four idle ones, then those four take their reserve and meet a
// full buffer

localparam int FullBufferReserve = 64;
localparam int FullBufferLateFirst = 12;

task automatic test_admission_full_buffer();
  logic [31:0] flux;
  logic [31:0] lost;
  logic [31:0] sent;
  logic [31:0] resident;
  longint total;

  bring_up();
  for (int channel = 0; channel < NumChannels; channel++) begin
    apb_write(CH_MODE(channel), FIXED);
    apb_write(CH_THR(channel), thr(1400, 1600));
  end
  apb_write(QUAL, qual(4, 4));
  apb_write(NORMAL_DEADTIME, 16);
  apb_write(ENERGY, energy(4, 0, 6));
  apb_write(CFD, cfd(4, 4, 4, 512));
  apb_write(MIN_RESERVE, FullBufferReserve);
  apb_write(SHARE, 4095);
  commit_and_wait();
  sink_never_ready();
  set_stall_limit(4 * (param("release") + 1000));
  start_acquisition();

  // Every entry is taken before the sink opens
  wait_sample(param("release"));
  total = 0;
  for (int channel = 0; channel < NumChannels; channel++) begin
    read_group(channel, flux, lost, sent, resident);
    total += resident;
    if (lost == 0) fail($sformatf("channel %0d lost nothing with the buffer full", channel));
    if (channel >= FullBufferLateFirst && resident != FullBufferReserve) begin
      fail($sformatf("channel %0d holds %0d entries, not its reserve of %0d", channel, resident,
                     FullBufferReserve));
    end
  end
  expect_count("resident events with the buffer full", total, 4096);

  sink_always_ready();
  wait_stream_idle(64, 200_000);
  read_all_groups();
endtask
