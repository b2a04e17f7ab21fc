// TIME_NOW reads with the access starting at every cycle phase, then loads
// that land on the last samples of a baseline block and one right after reset

// A read whose access starts at phase 0 to 2 returns the count of the period
// before, because the value is taken three cycles ahead of the access.

// With the reset BASELINE_SHIFT a block is 16 samples. A load whose sample is
// the last of an old block and whose new count starts a block ends the old
// block and starts a new one at the same sample.
localparam int BlockLoads = 3;
localparam int BlockLoadOffset[BlockLoads] = '{15, 14, 15};
localparam logic [23:0] BlockLoadPtime[BlockLoads] = '{24'h000040, 24'h000080, 24'h0000C7};
localparam longint BlockSamples = 16;

task automatic test_time_now_read_phases();
  logic [47:0] loaded;
  logic [47:0] value;
  logic [47:0] expected;
  longint load_period;
  longint setup_offset;
  longint latency;
  longint period;
  longint target;

  bring_up();

  // PTime wraps 249 periods after the load
  time_set_at_phase(2, 24'h000123, 24'hFFFF07, -1, -1, load_period, loaded);
  measure_apb_timing(setup_offset, latency);

  // one round before the wrap and one after it
  for (int round = 0; round < 2; round++) begin
    if (round == 1) wait_edge(4 * (load_period + 249) + 16);
    for (int access_phase = 0; access_phase < 4; access_phase++) begin
      read_time_now(longint'(cycle) + 1, access_phase, setup_offset, period, value);
      expected = loaded + 48'(period - load_period);
      if (value != expected) begin
        fail($sformatf(
             "TIME_NOW read with access at phase %0d, count of period %0d: %012h, expected %012h",
             access_phase,
             period,
             value,
             expected
             ));
      end
    end
  end

  // Each load is placed from the count of the previous one, a few dozen
  // periods ahead, at the write phase that changes with the case.
  for (int index = 0; index < BlockLoads; index++) begin
    target = longint'(cycle) / 4 + 40;
    while (64'(loaded + 48'(target - load_period)) % BlockSamples != BlockLoadOffset[index]) begin
      target++;
    end
    time_set_at_phase(index % 4, 24'h000456, BlockLoadPtime[index], -1, target, load_period,
                      loaded);
    if (load_period != target) begin
      fail($sformatf(
           "block load %0d lands at period %0d, planned for %0d", index, load_period, target));
    end
    wait_cycles(4 * 300);
  end

  // A load of PTime 0xFFFF00 as the first command after reset
  bring_up();
  time_set_at_phase(2, 24'h000123, 24'hFFFF00, -1, -1, load_period, loaded);
  wait_cycles(4 * 300);
endtask
