// Reset values, access types and PSLVERR cases of the register map

typedef struct {
  addr_t addr;
  logic [31:0] value;
} reg_expect_t;

typedef struct {
  addr_t addr;
  logic [31:0] legal;
  logic [31:0] illegal;
} reg_range_t;

typedef struct {
  addr_t addr;
  logic [31:0] written;
  logic [31:0] value;
} reg_reserved_t;

// Whole words: bits that no field names read 0.
task automatic expect_read(input addr_t addr, input logic [31:0] expected);
  logic [31:0] value;
  logic slverr;
  apb_read_status(addr, 3'b000, value, slverr);
  if (slverr) fail($sformatf("PSLVERR on read of %s", reg_name(addr)));
  else if (value !== expected) begin
    fail($sformatf("%s reads %08h, expected %08h", reg_name(addr), value, expected));
  end
endtask

task automatic expect_write_error(input addr_t addr, input logic [31:0] data);
  logic slverr;
  apb_write_status(addr, data, 4'hf, 3'b000, slverr);
  if (!slverr) fail($sformatf("no PSLVERR on write of %08h to %s", data, reg_name(addr)));
endtask

task automatic expect_read_error(input addr_t addr);
  logic [31:0] value;
  logic slverr;
  apb_read_status(addr, 3'b000, value, slverr);
  if (!slverr) fail($sformatf("no PSLVERR on read of %s", reg_name(addr)));
endtask

task automatic test_register_access();
  reg_expect_t resets[$];
  reg_range_t ranges[$];
  reg_reserved_t reserved[$];
  addr_t read_only[$];
  addr_t unmapped[$];
  logic [31:0] value;
  logic slverr;

  bring_up();

  // reset values
  resets = '{
      '{ID, ID_VALUE},
      '{VERSION, VERSION_VALUE},
      '{CTRL, 32'h0},
      '{COMMIT_PENDING, 32'h0},
      '{IRQ_STATUS, 32'h0},
      '{IRQ_MASK, 32'h0},
      '{TIME_LOAD_HI, 32'h0},
      '{TIME_LOAD_LO, 32'h0},
      '{PPS_PERIOD, 32'h0},
      '{ERROR_COUNTS, 32'h0},
      '{LANE_STATUS, 32'h0f},
      '{CONFIG_CORRECTIONS, 32'h0},
      '{SPEC_OVERRUNS, 32'h0},
      '{SPEC_ERRORS, 32'h0},
      '{BURST_COUNT, 32'h0},
      '{SNAP_CAPTURES, 32'h0},
      '{SNAP_MISSED, 32'h0},
      '{SNAP_ERRORS, 32'h0}
  };
  for (int lane = 0; lane < 4; lane++) resets.push_back('{PATTERN_ERRORS(lane), 32'h0});
  for (addr_t addr = 12'h080; addr <= 12'h0D4; addr += 4)
    resets.push_back('{addr, reset_value(addr)});
  for (int index = 0; index < NumPairs; index++) resets.push_back('{PAIR(index), 32'h0});
  for (addr_t addr = 12'h300; addr <= 12'h328; addr += 4) resets.push_back('{addr, reset_value(addr)});
  for (int channel = 0; channel < NumChannels; channel++) begin
    resets.push_back('{CH_THR(channel), thr(40, 64)});
    resets.push_back('{CH_MODE(channel), 32'h4});
    resets.push_back('{CH_TRIM(channel), 32'h0});
    resets.push_back('{CH_SHAPE(channel), shape(32, 16, 0)});
    resets.push_back('{CH_PZ(channel), 32'h0});
    resets.push_back('{CH_SPEC(channel), spec_bins(0, 7)});
    for (int index = 0; index < CountersPerChannel - 1; index++) begin
      resets.push_back('{counter(channel, index), 32'h0});
    end
  end
  foreach (resets[index]) expect_read(resets[index].addr, resets[index].value);

  // read-only registers refuse writes and keep their value
  read_only = '{
      ID,
      VERSION,
      STATUS,
      COMMIT_PENDING,
      TIME_NOW_HI,
      TIME_NOW_LO,
      PPS_PERIOD,
      ERROR_COUNTS,
      LANE_STATUS,
      PATTERN_ERRORS(2),
      CONFIG_CORRECTIONS,
      SPEC_OVERRUNS,
      SPEC_ERRORS,
      BURST_COUNT,
      SNAP_CAPTURES,
      SNAP_MISSED,
      SNAP_ERRORS,
      FLUX(3),
      BASELINE(15)
  };
  foreach (read_only[index]) expect_write_error(read_only[index], 32'h5);
  expect_read(ID, ID_VALUE);
  expect_read(FLUX(3), 32'h0);

  // write-only registers read 0
  expect_read(COMMIT, 32'h0);
  expect_read(CMD, 32'h0);

  // read-write fields, written with every reserved bit set
  apb_write(IRQ_MASK, 32'hffff_ffff);
  expect_read(IRQ_MASK, IrqAll);
  apb_write(IRQ_MASK, 32'h0);
  apb_write(TIME_LOAD_HI, 32'hffab_cdef);
  expect_read(TIME_LOAD_HI, 32'h00ab_cdef);
  apb_write(TIME_LOAD_LO, 32'hff12_3456);
  expect_read(TIME_LOAD_LO, 32'h0012_3456);
  apb_write(CTRL, 32'hffff_fff0);
  expect_read(CTRL, 32'h0000_01f0);
  apb_write(CTRL, 32'h0);

  // write one to clear on a clear register changes nothing
  apb_write(IRQ_STATUS, IrqAll);
  expect_read(IRQ_STATUS, 32'h0);

  // byte strobes and an ignored PPROT
  apb_write(NORMAL_DEADTIME, 32'd450);
  apb_write(NORMAL_DEADTIME, 32'h0000_77ff, 4'b0001);
  expect_read(NORMAL_DEADTIME, 32'h01ff);
  apb_write(CH_THR(4), thr(10, 20));
  apb_write(CH_THR(4), 32'h1234_5678, 4'b1100);
  expect_read(CH_THR(4), {16'h1234, 16'd10});
  apb_write_status(CH_PZ(7), 32'h0000_0321, 4'hf, 3'b111, slverr);
  expect_flag("PSLVERR with PPROT 7", slverr, 1'b0);
  expect_read(CH_PZ(7), 32'h321);

  // A write outside the legal range is refused and the shadow value stays.
  ranges = '{
      '{NORMAL_DEADTIME, 32'd16, 32'd15},
      '{SAT_HOLDOFF, 32'd1, 32'd0},
      '{MAX_DURATION, 32'd16, 32'd15},
      '{QUAL, qual(1, 255), qual(0, 12)},
      '{QUAL, qual(255, 1), qual(12, 0)},
      '{FILTER, filter(3, 3, 16), filter(3, 2, 16)},
      '{FILTER, filter(0, 6, 16), filter(0, 7, 16)},
      '{ENERGY, energy(1, 8, 6), energy(0, 8, 6)},
      '{ENERGY, energy(1023, 8, 6), energy(0, 8, 6)},
      '{CFD, cfd(1, 1, 16, 65535), cfd(0, 1, 16, 0)},
      '{CFD, cfd(15, 7, 16, 0), cfd(15, 0, 16, 512)},
      '{LINK_BUDGET, 32'd4500, 32'd4501},
      '{BUDGET_BURST, 32'd1, 32'd0},
      '{MIN_RESERVE, 32'd256, 32'd257},
      '{RAMP, 32'd12, 32'd13},
      '{ENG_PERIOD, 32'd1, 32'd0},
      '{ENG_PERIOD, 32'd1000, 32'd1001},
      '{CH_SHAPE(5), shape(1, 0, 0), shape(0, 0, 0)},
      '{CH_SHAPE(5), shape(128, 128, 0), shape(129, 16, 0)},
      '{CH_SHAPE(5), shape(128, 128, 0), shape(32, 129, 0)},
      '{PAIR_WINDOW, 32'd15, 32'd16},
      '{PAIR_WINDOW, 32'd0, 32'd255},
      '{SPEC_PERIOD, 32'd1, 32'd0},
      '{SPEC_PERIOD, 32'd1000, 32'd1001},
      '{SPEC_BUDGET, 32'd0, 32'd4501},
      '{SPEC_BUDGET, 32'd4500, 32'd65535},
      '{SPEC_BURST, 32'd517, 32'd516},
      '{SPEC_BURST, 32'd65535, 32'd0},
      '{SNAP_PRESCALE, 32'd1, 32'd0},
      '{WAVE_BUDGET, 32'd0, 32'd4501},
      '{WAVE_BUDGET, 32'd4500, 32'd65535},
      '{WAVE_BURST, 32'd517, 32'd516},
      '{WAVE_BURST, 32'd65535, 32'd0}
  };
  foreach (ranges[index]) begin
    apb_write(ranges[index].addr, ranges[index].legal);
    expect_read(ranges[index].addr, ranges[index].legal);
    expect_write_error(ranges[index].addr, ranges[index].illegal);
    expect_read(ranges[index].addr, ranges[index].legal);
  end

  // Shadowed registers keep their fields and drop the reserved bits. CH_TRIM
  // is not sign-extended.
  reserved = '{
      '{QUAL, 32'hffff_0c0c, qual(12, 12)},
      '{FILTER, 32'hffff_ffce, filter(2, 4, 16'hffff)},
      '{VETO, 32'hfffe_fc05, veto(5, 0)},
      '{CPD_MASK, 32'hffff_0000, 32'h0},
      '{PAIR_WINDOW, 32'hffff_ff03, 32'h3},
      '{MIN_RESERVE, 32'hffff_fe10, 32'h10},
      '{SHARE, 32'hffff_f100, 32'h100},
      '{RAMP, 32'hffff_fff6, 32'h6},
      '{ENG_PERIOD, 32'hffff_fc05, 32'h5},
      '{PAIR(3), 32'hffff_fe21, pair(1, 2) & ~32'h100},
      '{CH_MODE(2), 32'hffff_fffc, 32'h4},
      '{CH_TRIM(2), 32'hffff_e123, 32'h0000_2123},
      '{CH_SHAPE(2), 32'hfff0_1020, shape(32, 16, 0)},
      '{CH_PZ(2), 32'hffff_0007, 32'h7},
      '{SPEC_CTRL, 32'hffff_fffe, 32'h0},
      '{SPEC_PERIOD, 32'hffff_fc05, 32'h5},
      '{SPEC_MASK, 32'habcd_1234, 32'h1234},
      '{SPEC_BUDGET, 32'hffff_0010, 32'h10},
      '{SPEC_BURST, 32'hffff_0400, 32'h400},
      '{CH_SPEC(2), 32'hfff5_0010, spec_bins(16, 5)},
      '{SNAP_CAPTURE(1), 32'hffff_fefd, 32'h0000_000d},
      '{SNAP_CTRL, 32'hffff_ffdd, 32'h0000_0111},
      '{SNAP_TRIG_MASK, 32'habcd_1234, 32'h0000_1234},
      '{SNAP_PRESCALE, 32'hffff_0007, 32'h0000_0007},
      '{SNAP_PRE, 32'hffff_fc05, 32'h0000_0005},
      '{SNAP_LENGTH, 32'hffff_f802, 32'h0000_0002},
      '{WAVE_BUDGET, 32'hffff_0010, 32'h0000_0010},
      '{WAVE_BURST, 32'hffff_0400, 32'h0000_0400}
  };
  foreach (reserved[index]) begin
    apb_write(reserved[index].addr, reserved[index].written);
    expect_read(reserved[index].addr, reserved[index].value);
  end
  // snapshot settings that the COMMIT below accepts
  apb_write(SNAP_CTRL, 32'h0);
  apb_write(SNAP_PRE, 32'd256);
  apb_write(SNAP_LENGTH, 32'd1024);

  // A pair may not name one channel twice, nor a channel of another enabled
  // pair. A refused write leaves the pair as it was.
  apb_write(PAIR(0), pair(4, 5));
  expect_write_error(PAIR(1), pair(6, 5));
  expect_write_error(PAIR(1), pair(4, 7));
  expect_write_error(PAIR(1), pair(5, 4));
  expect_write_error(PAIR(2), pair(9, 9));
  expect_read(PAIR(2), 32'h0);
  apb_write(PAIR(2), {23'h0, 1'b0, 4'd9, 4'd9});
  expect_read(PAIR(2), 32'h99);
  apb_write(PAIR(1), {23'h0, 1'b0, 4'd6, 4'd5});
  expect_write_error(PAIR(1), 32'h0000_0100);
  expect_read(PAIR(1), 32'h65);
  apb_write_status(PAIR(1), 32'h0000_0100, 4'b0010, 3'b000, slverr);
  expect_flag("PSLVERR on enabling PAIR(1) by its strobe", slverr, 1'b1);
  expect_read(PAIR(1), 32'h65);
  apb_write(PAIR(0), pair(5, 4));
  apb_write(PAIR(0), {23'h0, 1'b0, 4'd4, 4'd5});
  apb_write(PAIR(1), pair(5, 6));
  apb_write_status(PAIR(0), 32'h0000_0100, 4'b0010, 3'b000, slverr);
  expect_flag("PSLVERR on enabling PAIR(0) by its strobe", slverr, 1'b1);
  expect_read(PAIR(0), 32'h45);
  apb_write(PAIR(3), pair(15, 0));
  for (int index = 0; index < NumPairs; index++) apb_write(PAIR(index), 32'h0);

  // addresses with no register, and unaligned ones
  unmapped = '{
      12'h001,
      12'h082,
      12'h050,
      12'h070,
      12'h07C,
      12'h0D8,
      12'h0DC,
      12'h118,
      12'h11C,
      12'h2F8,
      12'h32C,
      12'h3FC,
      12'h430,
      12'h7FC,
      12'h800,
      12'hFFC
  };
  foreach (unmapped[index]) begin
    expect_read_error(unmapped[index]);
    expect_write_error(unmapped[index], 32'h0);
  end

  // TIME_SET is refused unless the block is stopped
  start_acquisition();
  expect_write_error(CMD, TIME_SET);
  stop_acquisition();
  wait_status(StatusStopped, 1'b1, 2_000);
  apb_write(CMD, TIME_SET);

  // SPEC_CTRL keeps bit 0 only, and is cleared again so that spectra stay off
  apb_write(SPEC_CTRL, 32'hffff_ffff);
  expect_read(SPEC_CTRL, SPEC_ENABLE);
  apb_write(SPEC_CTRL, 32'h0);

  // none of the refused writes reached the committed set
  apb_write(COMMIT, 1);
  wait_commit_done(20_000);
  apb_read(NORMAL_DEADTIME, value);
  expect_count("NORMAL_DEADTIME after the range checks", value[15:0], 16);

  // with no upset the scrubber corrects nothing, and spectra never ran
  expect_read(CONFIG_CORRECTIONS, 32'h0);
  expect_read(SPEC_OVERRUNS, 32'h0);
  expect_read(SPEC_ERRORS, 32'h0);
  expect_read(BURST_COUNT, 32'h0);
  apb_read(STATUS, value);
  expect_flag("STATUS.SPEC_ACTIVE with spectra off", value[StatusSpecActive], 1'b0);
  expect_flag("STATUS.SPEC_BUSY with spectra off", value[StatusSpecBusy], 1'b0);
  expect_count("STATUS snapshot bits with the unit idle", value[StatusSnapSending:StatusSnapArmed], 0);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.CONFIG_UPSET", value[IrqConfigUpset], 1'b0);
endtask
