// Bank bit flips at the edges of what one read decides: in the clear passes, around the late
// increments at a swap, and two flips found by one read

typedef struct {
  longint cycle;
  int channel;
  int bank;
  int bin;
  logic [38:0] pattern;
} timed_flip_t;

localparam logic [38:0] OneBit = 39'h8;
localparam logic [38:0] OtherBit = 39'h10;
localparam logic [38:0] ThirdBit = 39'h20;
localparam logic [38:0] TwoBits = 39'h3;

function automatic int spectrum_address(input int channel, input int bin);
  return 512 * (channel % 4) + bin;
endfunction

// A flip in the cycle that a clear started in cycle start writes its word, or later.
function automatic timed_flip_t clear_flip(input longint start, input int channel, input int bank,
                                           input int bin, input logic [38:0] pattern,
                                           input int after);
  return '{start + 3 + spectrum_address(channel, bin) + after, channel, bank, bin, pattern};
endfunction

// Make each flip just before the edge of its cycle.
task automatic flip_at_cycles(input timed_flip_t flips[$]);
  flips.sort() with (item.cycle);
  @(posedge clk);
  #(ClockPeriod / 4);
  foreach (flips[index]) begin
    if (longint'(cycle) > flips[index].cycle) begin
      fail($sformatf("flip of channel %0d bin %0d meant for cycle %0d, now %0d",
                     flips[index].channel, flips[index].bin, flips[index].cycle, cycle));
      return;
    end
    while (longint'(cycle) < flips[index].cycle) begin
      @(posedge clk);
      #(ClockPeriod / 4);
    end
    flip_spectrum_now(flips[index].channel, flips[index].bank, flips[index].bin,
                      flips[index].pattern);
  end
endtask

task automatic test_spectra_ecc_corners();
  localparam int EmptyBin = 505;
  localparam int Integrations = 3;
  bin_maps_t maps;
  channel_counts_t flux[4];
  int busy[NumChannels];
  timed_flip_t flips[$];
  longint start;
  logic [15:0] flagged[Integrations];
  int corrected;
  int uncorrectable;
  logic closing;
  int state[4];
  int late_slot[4];
  int late_bin[4];
  longint read_edge[4];
  spectrum_t all[$];
  spectrum_t spectrum;
  logic [31:0] value;

  bring_up();
  measure_lock();
  set_all_thresholds(40, 64);
  set_line_bins(maps);
  commit_and_wait();
  apb_write(IRQ_MASK, IrqAll);
  start_acquisition();
  foreach (flagged[number]) flagged[number] = '0;
  corrected = 0;
  uncorrectable = 0;

  // Enable clear. Both banks are cleared from the enable on. Channel 2's busiest bin is
  // flipped in the cycle its clear writes it, and channel 1's a cycle later, which the first
  // increment of integration 0 finds. In bank 1 two empty bins get the same, and the
  // readout of integration 1 corrects the one that is left.
  wait_sample(param("enable_at"));
  foreach (busy[channel]) busy[channel] = busiest_bin(channel, maps[channel]);
  apb_write(SPEC_PERIOD, 1);
  apb_write(SPEC_MASK, 32'hFFFF);
  apb_write(SPEC_CTRL, SPEC_ENABLE);
  apb_write(COMMIT, 1);
  start = apb_last_cycle + 1;
  flips.delete();
  flips.push_back(clear_flip(start, 2, 0, busy[2], TwoBits, 0));
  flips.push_back(clear_flip(start, 1, 0, busy[1], TwoBits, 1));
  flips.push_back(clear_flip(start, 10, 1, EmptyBin, TwoBits, 0));
  flips.push_back(clear_flip(start, 9, 1, EmptyBin, OneBit, 1));
  flip_at_cycles(flips);
  flagged[0][1] = 1'b1;
  uncorrectable++;
  corrected++;
  wait_commit_done(20_000);

  // Two flips before one read, in the quiet end of a pulse period of integration 0. On
  // busy bins the next increment reads them: channel 3's cancel, channel 4's are two bits,
  // and channel 5's are three, which the code takes for one flipped check bit. On empty
  // bins the readout reads them: channel 6's cancel and channel 7's are two bits.
  wait_sample(param("flip_at"));
  flip_spectrum_bits(3, 0, busy[3], OneBit);
  flip_spectrum_bits(3, 0, busy[3], OneBit);
  flip_spectrum_bits(4, 0, busy[4], OneBit);
  flip_spectrum_bits(4, 0, busy[4], OtherBit);
  flip_spectrum_bits(5, 0, busy[5], OneBit);
  flip_spectrum_bits(5, 0, busy[5], TwoBits);
  flip_spectrum_bits(6, 0, EmptyBin, TwoBits);
  flip_spectrum_bits(6, 0, EmptyBin, TwoBits);
  flip_spectrum_bits(7, 0, EmptyBin, OneBit);
  flip_spectrum_bits(7, 0, EmptyBin, ThirdBit);
  flagged[0][4] = 1'b1;
  flagged[0][7] = 1'b1;
  uncorrectable += 2;
  corrected++;

  // Late increments. Every channel reports one sample before boundary 2, so after the swap
  // each lane holds reports of integration 0 that wait for their bank read. Lane 0's word
  // is flipped before its read and lane 1's twice, lane 2's between its read and its write,
  // and lane 3's after its write, where the readout finds it.
  wait_sample(boundary_sample(2) - 100);
  closing = spec_acc_bank();
  while (spec_acc_bank() == closing) @(posedge clk);
  foreach (state[lane]) state[lane] = 0;
  repeat (40) begin
    @(posedge clk);
    #(ClockPeriod / 4);
    for (int lane = 0; lane < 4; lane++) begin
      spec_held_t view;
      int channel;
      view = spec_lane_held(lane);
      channel = 4 * lane + late_slot[lane];
      case (state[lane])
        0: begin
          for (int slot = 3; slot >= 0; slot--) begin
            if (view.held[slot] && view.bank[slot] == closing) begin
              late_slot[lane] = slot;
              late_bin[lane]  = int'(view.bin[slot]);
              state[lane]     = 1;
            end
          end
          channel = 4 * lane + late_slot[lane];
          if (state[lane] == 1 && lane == 0) begin
            flip_spectrum_now(channel, closing, late_bin[lane], TwoBits);
            state[lane] = 3;
          end else if (state[lane] == 1 && lane == 1) begin
            flip_spectrum_now(channel, closing, late_bin[lane], OneBit);
            flip_spectrum_now(channel, closing, late_bin[lane], OtherBit);
            state[lane] = 3;
          end
          if (state[lane] == 3) begin
            flagged[0][channel] = 1'b1;
            uncorrectable++;
          end
        end
        1: begin
          if (!view.held[late_slot[lane]]) begin
            read_edge[lane] = longint'(cycle) - 1;
            if (lane == 2) begin
              flip_spectrum_now(channel, closing, late_bin[lane], TwoBits);
              state[lane] = 3;
            end else begin
              state[lane] = 2;
            end
          end
        end
        2: begin
          if (longint'(cycle) >= read_edge[lane] + 8) begin
            flip_spectrum_now(channel, closing, late_bin[lane], TwoBits);
            flagged[0][channel] = 1'b1;
            uncorrectable++;
            state[lane] = 3;
          end
        end
        default: ;
      endcase
    end
  end
  foreach (state[lane]) begin
    if (state[lane] != 3) begin
      fail($sformatf("no report of lane %0d waited for its bank read after the swap", lane));
    end
  end
  wait_sample(boundary_sample(2) + 300);
  read_all_flux(flux[2]);

  // The clear after readout 0. Channel 13's busiest bin is flipped in the cycle the clear
  // writes it. Channel 14's busiest bin and channel 11's empty bin are flipped a cycle after
  // theirs, and integration 2 finds them in bank 0 again.
  wait_spectra(NumChannels, 40_000);
  spectra_of(-1, all);
  start = 0;
  foreach (all[index]) if (all[index].number == 0 && all[index].last_cycle > start) start = all[index].last_cycle;
  flips.delete();
  flips.push_back(clear_flip(start, 13, 0, busy[13], TwoBits, 0));
  flips.push_back(clear_flip(start, 14, 0, busy[14], TwoBits, 1));
  flips.push_back(clear_flip(start, 11, 0, EmptyBin, OneBit, 1));
  flip_at_cycles(flips);
  flagged[2][14] = 1'b1;
  uncorrectable++;
  corrected++;

  flux_before_boundary(3, flux[3]);
  wait_sample(boundary_sample(3) + 20_000);
  spectra_disable();
  wait_sample(boundary_sample(4));
  wait_spectra(Integrations * NumChannels, 40_000);
  wait_status(StatusSpecBusy, 1'b0, 10_000);

  // Flags and counters as the flips were meant to fall, and integration 1 whole
  apb_read(SPEC_ERRORS, value);
  expect_count("SPEC_ERRORS.CORRECTED", value[15:0], corrected);
  expect_count("SPEC_ERRORS.UNCORRECTABLE", value[31:16], uncorrectable);
  apb_read(IRQ_STATUS, value);
  expect_flag("IRQ_STATUS.SPEC_SINGLE", value[IrqSpecSingle], 1'b1);
  expect_flag("IRQ_STATUS.SPEC_DOUBLE", value[IrqSpecDouble], 1'b1);
  for (int number = 0; number < Integrations; number++) begin
    expect_readout(number, 16'hFFFF);
    expect_counts_seen(number);
    for (int channel = 0; channel < NumChannels; channel++) begin
      if (!spectrum_of(channel, number, spectrum)) continue;
      expect_flag($sformatf("UNCORRECTABLE of channel %0d integration %0d", channel, number),
                  spectrum.uncorrectable, flagged[number][channel]);
    end
  end
  check_integration(1, 2, 3, 16'hFFFF, maps, flux[2], flux[3], 1'b0, 16'h0);
endtask
