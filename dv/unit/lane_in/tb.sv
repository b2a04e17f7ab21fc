// Input lanes and frame lock against a port-level model of the ADC and the lock rule
module tb;
  import hdq_pkg::*;

  localparam int PortLatency = 3;
  localparam int CodeMax = (1 << ADC_WIDTH) - 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  // Ports and wiring
  logic        [ NUM_LANES-1:0][ ADC_WIDTH-1:0] adc_data;
  logic        [ NUM_LANES-1:0]                 adc_ovr;
  logic        [ NUM_LANES-1:0]                 adc_frame;
  logic        [ NUM_LANES-1:0]                 adc_valid;
  logic        [ NUM_LANES-1:0]                 frame_seen;
  logic        [ NUM_LANES-1:0][SLOT_WIDTH-1:0] lane_delay;
  logic        [ NUM_LANES-1:0]                 lane_locked;
  logic        [ NUM_LANES-1:0]                 align_error;
  logic                                         frame_locked;
  logic        [SLOT_WIDTH-1:0]                 frame_phase;
  logic                                         frame_end;
  logic                                         realign;
  logic        [ NUM_LANES-1:0]                 test_pattern;
  logic                                         acq_enable;
  hdq_cfg_t                                     cfg;
  hdq_time_t                                    time_code;
  hdq_sample_t [ NUM_LANES-1:0]                 sample;
  logic        [ NUM_LANES-1:0]                 pattern_error;

  hdq_frame_align u_frame_align (
      .clk         (clk),
      .rst_n       (rst_n),
      .adc_valid   (adc_valid),
      .frame_seen  (frame_seen),
      .realign     (realign),
      .lane_delay  (lane_delay),
      .lane_locked (lane_locked),
      .align_error (align_error),
      .frame_locked(frame_locked),
      .frame_phase (frame_phase),
      .frame_end   (frame_end)
  );

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    hdq_lane_in #(
        .LANE(lane)
    ) u_lane_in (
        .clk          (clk),
        .rst_n        (rst_n),
        .adc_data     (adc_data[lane]),
        .adc_ovr      (adc_ovr[lane]),
        .adc_frame    (adc_frame[lane]),
        .adc_valid    (adc_valid[lane]),
        .frame_seen   (frame_seen[lane]),
        .lane_delay   (lane_delay[lane]),
        .lane_locked  (lane_locked[lane]),
        .acq_enable   (acq_enable),
        .cfg          (cfg),
        .test_pattern (test_pattern[lane]),
        .time_code    (time_code),
        .sample       (sample[lane]),
        .pattern_error(pattern_error[lane])
    );
  end

  // Time base as the lanes expect it: one count per period, from the first lock
  logic                  time_started;
  logic                  time_start;
  logic [TIME_WIDTH-1:0] time_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      time_started <= 1'b0;
      time_start   <= 1'b0;
      time_count   <= '0;
    end else begin
      time_start <= frame_locked && frame_end;
      if (frame_locked && frame_end) begin
        time_started <= 1'b1;
        if (time_started) time_count <= time_count + 1'b1;
      end
    end
  end

  assign time_code = '{
          locked: time_started,
          phase: frame_phase,
          sample_start: time_start,
          sample_count: time_count
      };

  // ADC model. Lane L frames its samples at port cycles offset[L] + 4k, and sample k of
  // channel ch carries code_of(ch, k). Scenario code changes the plan at falling edges,
  // the port is driven at the rising edge that starts its cycle, and the checkers read
  // the outputs of the cycle that a rising edge ends.
  int          cycle = 0;
  int          errors = 0;
  int          offset                   [   NUM_LANES];
  int          latest_offset;
  logic        valid_plan               [   NUM_LANES];
  int          extra_marker_lane = -1;
  int          extra_marker_cycle = -1;
  logic        pattern_mode             [   NUM_LANES];
  int          pattern_start            [NUM_CHANNELS];
  int          pattern_glitch_every = 0;
  int          previous_code            [NUM_CHANNELS];
  logic        previous_known           [NUM_CHANNELS];
  int          pattern_window_start = 0;
  int          pattern_window_end = 0;
  int unsigned pattern_sent_errors      [   NUM_LANES];

  function automatic int floor_div(int value, int divisor);
    return (value >= 0) ? value / divisor : -((-value + divisor - 1) / divisor);
  endfunction

  function automatic int code_of(int channel, int k);
    int value;
    value = (channel * 1237 + k * 91 + ((k * k) % 517) + k / 7) % (CodeMax + 1);
    if (value < 0) value += CodeMax + 1;
    if ((k + channel) % 29 == 0) value = CodeMax;
    if ((k + 3 * channel) % 31 == 0) value = 0;
    return value;
  endfunction

  function automatic logic ovr_of(int channel, int k);
    return (k * 7 + channel * 5) % 37 == 0;
  endfunction

  // ACQ_EN changes in runs of one to a few cycles, so every phase of a sample period
  // sees a change
  function automatic logic acq_of(int port_cycle);
    return ((port_cycle * 13 + port_cycle / 3) % 7) < 3;
  endfunction

  logic acq_port[int];

  function automatic int pattern_code_of(int channel, int k);
    int value;
    value = (pattern_start[channel] + k) % (CodeMax + 1);
    if (value < 0) value += CodeMax + 1;
    if (pattern_glitch_every > 0 && k % pattern_glitch_every == 3)
      value = (value + 77) % (CodeMax + 1);
    return value;
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // Sample periods at the port, as Frame lock gives them. The old grid keeps its period
  // boundaries up to the first marker of the new grid, which starts the next index.
  int grid_edge = 0;
  int grid_index = 0;
  int next_edge = -1;
  int next_index = 0;
  int grid_checks = 0;
  int cut_seen[NUM_SLOTS + 1];

  function automatic int index_of(int port_cycle);
    return grid_index + floor_div(port_cycle - grid_edge, NUM_SLOTS);
  endfunction

  logic relocking = 1'b0;
  logic grid_checked = 1'b0;

  function automatic void grid_moves(int start);
    if (!relocking) begin
      grid_edge    = start;
      grid_index   = 0;
      next_edge    = -1;
      grid_checked = 1'b1;
      return;
    end
    if (next_edge >= 0) begin
      grid_edge  = next_edge;
      grid_index = next_index;
    end
    next_edge  = start;
    next_index = index_of(start - 1) + 1;
  endfunction

  always @(negedge rst_n) grid_checked = 1'b0;

  // The time code at the input stage's output names port cycle cycle - PortLatency

  always @(posedge clk) begin
    int port_cycle;
    int start;
    int index;
    int phase;
    port_cycle = cycle - PortLatency;
    if (rst_n && grid_checked && port_cycle >= grid_edge) begin
      if (next_edge >= 0 && port_cycle >= next_edge) begin
        start = next_edge;
        index = next_index;
      end else begin
        start = grid_edge;
        index = grid_index;
      end
      phase = port_cycle - start - NUM_SLOTS * floor_div(port_cycle - start, NUM_SLOTS);
      index = index + floor_div(port_cycle - start, NUM_SLOTS);
      if (port_cycle == next_edge - 1) cut_seen[phase+1]++;
      begin
        grid_checks++;
        if (time_code.locked !== 1'b1 || int'(time_code.phase) != phase ||
            int'(time_code.sample_count) != index) begin
          errors++;
          $error("port cycle %0d: time code %0d phase %0d, expected %0d phase %0d", port_cycle,
                 time_code.sample_count, time_code.phase, index, phase);
        end
      end
    end
  end

  // Port-level model of the lock rule, run on the values driven in each cycle
  int all_valid_cycle;
  int first_marker[NUM_LANES];
  int lock_cycle;
  int first_index_k;
  int release_cycle = 0;
  logic tracking_lock = 1'b0;

  always @(posedge clk) begin
    int port_cycle;
    logic [NUM_LANES-1:0] frame_now;
    logic [NUM_LANES-1:0] valid_now;
    port_cycle = cycle + 1;
    acq_enable <= acq_of(port_cycle);
    acq_port[port_cycle] = acq_of(port_cycle);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      int position;
      int k;
      int slot;
      int channel;
      int code;
      position = port_cycle - offset[lane];
      k = floor_div(position, NUM_SLOTS);
      slot = position - k * NUM_SLOTS;
      channel = lane * NUM_SLOTS + slot;
      code = pattern_mode[lane] ? pattern_code_of(channel, k) : code_of(channel, k);
      frame_now[lane] = slot == 0 || (lane == extra_marker_lane && port_cycle == extra_marker_cycle);
      valid_now[lane] = valid_plan[lane];
      adc_data[lane]  <= ADC_WIDTH'(code);
      adc_ovr[lane]   <= !pattern_mode[lane] && ovr_of(channel, k);
      adc_frame[lane] <= frame_now[lane];
      adc_valid[lane] <= valid_now[lane];

      // Pattern mismatches as the specification counts them
      if (pattern_mode[lane] && valid_now[lane]) begin
        if (previous_known[channel] && port_cycle >= pattern_window_start &&
            port_cycle < pattern_window_end && code != (previous_code[channel] + 1) % (CodeMax + 1)) begin
          pattern_sent_errors[lane]++;
        end
        previous_code[channel]  = code;
        previous_known[channel] = 1'b1;
      end
    end

    if (tracking_lock && port_cycle >= release_cycle) begin
      if (all_valid_cycle < 0 && valid_now == '1) all_valid_cycle = port_cycle;
      if (all_valid_cycle >= 0 && lock_cycle < 0) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          if (first_marker[lane] < 0 && frame_now[lane] && valid_now[lane]) begin
            first_marker[lane] = port_cycle;
          end
        end
        if (first_marker[0] >= 0 && first_marker[1] >= 0 && first_marker[2] >= 0 &&
            first_marker[3] >= 0) begin
          lock_cycle = port_cycle;
          first_index_k = floor_div(lock_cycle - latest_offset, NUM_SLOTS) + 1;
          grid_moves(latest_offset + NUM_SLOTS * first_index_k);
        end
      end
    end
  end

  // Output checker. A sample leaving in cycle t with slot s belongs to the ADC sample
  // whose latest marker was at port cycle t - PortLatency - s.
  logic        check_index_from_lock = 1'b1;
  logic        index_offset_known = 1'b0;
  int          index_offset;
  int          check_from_cycle = 0;
  int unsigned valid_seen                   [NUM_LANES];
  logic        expect_invalid               [NUM_LANES];
  logic        skip_data                    [NUM_LANES];
  int unsigned pattern_pulses               [NUM_LANES];

  function automatic int corrected_of(int channel, int code);
    return cfg.ch[channel].invert ? CodeMax - code : code;
  endfunction

  task automatic check_sample(int lane);
    int slot;
    int first_port;
    int k;
    int channel;
    int code;
    int expected;
    slot = int'(sample[lane].slot);
    channel = lane * NUM_SLOTS + slot;
    first_port = cycle - PortLatency - slot;
    if (expect_invalid[lane]) begin
      errors++;
      $error("lane %0d: valid sample while it should be invalid (cycle %0d)", lane, cycle);
    end
    if (floor_div(
            first_port - latest_offset, NUM_SLOTS
        ) * NUM_SLOTS != first_port - latest_offset) begin
      errors++;
      $error("lane %0d: slot %0d at cycle %0d is off the sample period", lane, slot, cycle);
      return;
    end
    // ACQ_EN as it stood in the port cycle before the sample period started
    if (acq_port.exists(first_port - 1) && sample[lane].acq !== acq_port[first_port-1]) begin
      errors++;
      $error("lane %0d slot %0d at cycle %0d: acq %0b, expected %0b", lane, slot, cycle,
             sample[lane].acq, acq_port[first_port-1]);
    end
    if (skip_data[lane]) return;
    k = (first_port - latest_offset) / NUM_SLOTS;
    code = code_of(channel, k);
    expected = corrected_of(channel, code) + int'(cfg.ch[channel].trim);
    if (int'(sample[lane].x) != expected) begin
      errors++;
      $error("channel %0d sample %0d: x %0d, expected %0d", channel, k, sample[lane].x, expected);
    end
    if (sample[lane].saturated != (ovr_of(
            channel, k
        ) || corrected_of(
            channel, code
        ) == CodeMax)) begin
      errors++;
      $error("channel %0d sample %0d: saturated %0b", channel, k, sample[lane].saturated);
    end
    if (check_index_from_lock) begin
      if (k < first_index_k) begin
        errors++;
        $error("channel %0d: valid sample %0d ahead of index 0 (%0d)", channel, k, first_index_k);
      end
      if (int'(sample[lane].index) != ((k - first_index_k) & 8'hFF)) begin
        errors++;
        $error("channel %0d sample %0d: index %0d, expected %0d", channel, k, sample[lane].index,
               (k - first_index_k) & 8'hFF);
      end
    end else if (!index_offset_known) begin
      index_offset_known = 1'b1;
      index_offset = (int'(sample[lane].index) - k) & 8'hFF;
    end else if (int'(sample[lane].index) != ((k + index_offset) & 8'hFF)) begin
      errors++;
      $error("channel %0d sample %0d: index %0d breaks the count", channel, k, sample[lane].index);
    end
  endtask

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (pattern_error[lane] &&
            cycle >= pattern_window_start + PortLatency + int'(lane_delay[lane]) &&
            cycle < pattern_window_end + PortLatency + int'(lane_delay[lane])) begin
          pattern_pulses[lane]++;
        end
        if (pattern_error[lane] && !test_pattern[lane]) begin
          errors++;
          $error("lane %0d: pattern error outside test-pattern mode", lane);
        end
        if (sample[lane].valid) begin
          valid_seen[lane]++;
          if (cycle >= check_from_cycle) check_sample(lane);
        end
      end
    end
  end

  // Scenario helpers
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic randomize_cfg();
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel] = CH_CFG_RESET;
      cfg.ch[channel].invert = 1'($urandom_range(0, 1));
      cfg.ch[channel].trim = TRIM_WIDTH'($urandom_range(0, (1 << TRIM_WIDTH) - 1));
    end
    cfg.ch[0].trim   = TRIM_WIDTH'(-8192);
    cfg.ch[1].trim   = TRIM_WIDTH'(8191);
    cfg.ch[1].invert = 1'b1;
  endtask

  // The latest lanes define slot 0, so when every lane is early none is
  task automatic set_offsets(int base, logic [NUM_LANES-1:0] early);
    latest_offset = (early == '1) ? base - 1 : base;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      offset[lane] = base - int'(early[lane]);
    end
    check_from_cycle = cycle + PortLatency + 3;
  endtask

  task automatic clear_counts();
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      valid_seen[lane] = 0;
      pattern_pulses[lane] = 0;
      pattern_sent_errors[lane] = 0;
    end
  endtask

  task automatic start_lock_model();
    all_valid_cycle = -1;
    lock_cycle = -1;
    first_index_k = 1 << 30;
    for (int lane = 0; lane < NUM_LANES; lane++) first_marker[lane] = -1;
    tracking_lock = 1'b1;
  endtask

  task automatic expect_lock(string name, logic [NUM_LANES-1:0] early);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (lane_locked[lane] !== 1'b1 || frame_locked !== 1'b1) begin
        errors++;
        $error("%s: lane %0d not locked", name, lane);
      end
      if (lane_delay[lane] !== SLOT_WIDTH'(early[lane] && early != '1)) begin
        errors++;
        $error("%s: lane %0d delay %0d", name, lane, lane_delay[lane]);
      end
    end
  endtask

  // Valid words of each lane in the six output cycles after a REALIGN acts
  localparam int HoldWindow = 6;

  int hold_act = -1;
  logic hold_valid[NUM_LANES][HoldWindow];

  always @(posedge clk) begin
    if (hold_act >= 0 && cycle > hold_act && cycle <= hold_act + HoldWindow) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        hold_valid[lane][cycle-hold_act-1] = sample[lane].valid;
      end
    end
  end

  logic [NUM_LANES-1:0] relock_masks[9] = '{
      4'b0000,
      4'b0011,
      4'b1100,
      4'b0000,
      4'b0101,
      4'b1010,
      4'b1110,
      4'b0001,
      4'b1111
  };

  // The framing moves by move cycles and the lanes take new_early, then a REALIGN acts at
  // port cycle act, with (act - latest marker) mod 4 equal to act_phase
  task automatic relock_case(int move, logic [NUM_LANES-1:0] new_early, int act_phase);
    int act;
    int count_before;
    int old_delay[NUM_LANES];
    logic [NUM_LANES-1:0] moved;
    string name;
    name = $sformatf("realign move %0d early %b at phase %0d", move, new_early, act_phase);
    for (int lane = 0; lane < NUM_LANES; lane++) old_delay[lane] = int'(lane_delay[lane]);
    moved = '0;
    begin
      int old_offset[NUM_LANES];
      for (int lane = 0; lane < NUM_LANES; lane++) old_offset[lane] = offset[lane];
      set_offsets(latest_offset + move, new_early);
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        moved[lane] = ((offset[lane] - old_offset[lane]) % NUM_SLOTS) != 0;
      end
    end
    check_index_from_lock = 1'b0;
    index_offset_known = 1'b0;

    // Until REALIGN the lanes stay on the old framing, so their samples are not checked
    check_from_cycle = cycle + 1000;
    wait_cycles(12);
    if (align_error != moved) begin
      errors++;
      $error("%s: alignment error %b, expected %b", name, align_error, moved);
    end

    // A REALIGN raised in the cycle that the testbench counts as c acts at port cycle c
    act = cycle + 2;
    while (((act - latest_offset) % NUM_SLOTS + NUM_SLOTS) % NUM_SLOTS != act_phase) act++;
    wait_cycles(act - 1 - cycle);
    release_cycle = act;
    relocking = 1'b1;
    start_lock_model();
    wait_cycles(1);
    hold_act = act;
    check_from_cycle = act + PortLatency + 3;
    realign = 1'b1;
    wait_cycles(1);
    realign = 1'b0;
    wait_cycles(1);
    if (lane_locked !== '0 || align_error !== '0 || frame_locked !== 1'b1) begin
      errors++;
      $error("%s: lane_locked %b align_error %b frame_locked %b", name, lane_locked, align_error,
             frame_locked);
    end
    count_before = int'(time_count);
    clear_counts();
    wait_cycles(60);
    tracking_lock = 1'b0;
    relocking = 1'b0;
    expect_lock(name, new_early);

    // The words that the port took up to act - 1 stay valid, on the old delays
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      for (int step = 0; step < HoldWindow; step++) begin
        if (hold_valid[lane][step] !== (step + 1 <= 2 + old_delay[lane])) begin
          errors++;
          $error("%s: lane %0d valid %b in cycle %0d after the act, old delay %0d", name, lane,
                 hold_valid[lane][step], step + 1, old_delay[lane]);
        end
      end
      if (valid_seen[lane] < 40 || align_error[lane] !== 1'b0) begin
        errors++;
        $error("%s: lane %0d gave %0d valid samples, align_error %b", name, lane, valid_seen[lane],
               align_error[lane]);
      end
    end
    hold_act = -1;
    if (int'(time_count) < count_before + 13 || int'(time_count) > count_before + 16) begin
      errors++;
      $error("%s: the sample counter went from %0d to %0d in 60 cycles", name, count_before,
             time_count);
    end
  endtask

  // Reset released at a chosen phase of the ADC framing, lanes valid at staggered times
  task automatic lock_after_reset(int reset_phase, logic [NUM_LANES-1:0] early, int run_cycles);
    int base;
    int valid_delay[NUM_LANES];
    int expected_valid;
    string name;
    name  = $sformatf("phase %0d early %b", reset_phase, early);
    rst_n = 1'b0;
    for (int lane = 0; lane < NUM_LANES; lane++) valid_plan[lane] = 1'b0;
    check_index_from_lock = 1'b1;
    index_offset_known = 1'b0;
    randomize_cfg();
    wait_cycles(3);
    base = cycle + 8 + int'($urandom_range(0, 3));
    set_offsets(base, early);

    // Release in a cycle r with (r - latest marker) mod 4 equal to reset_phase
    release_cycle = cycle + 4;
    while (((release_cycle - latest_offset) % 4 + 4) % 4 != reset_phase) release_cycle++;
    wait_cycles(release_cycle - cycle);
    clear_counts();
    start_lock_model();
    rst_n = 1'b1;

    for (int lane = 0; lane < NUM_LANES; lane++) valid_delay[lane] = int'($urandom_range(0, 9));
    for (int step = 0; step < 10; step++) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (valid_delay[lane] == step) valid_plan[lane] = 1'b1;
      end
      wait_cycles(1);
    end
    wait_cycles(run_cycles);

    // Every lane sends one valid sample per cycle from index 0 on
    expected_valid = cycle - (latest_offset + NUM_SLOTS * first_index_k + PortLatency);
    expect_lock(name, early);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (align_error[lane] !== 1'b0) begin
        errors++;
        $error("%s: lane %0d shows an alignment error", name, lane);
      end
      if (int'(valid_seen[lane]) != expected_valid) begin
        errors++;
        $error("%s: lane %0d gave %0d valid samples, expected %0d", name, lane, valid_seen[lane],
               expected_valid);
      end
    end
    tracking_lock = 1'b0;
  endtask

  initial begin
    int seed;
    int lanes_with_pattern;
    logic [NUM_LANES-1:0] early;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    realign = 1'b0;
    test_pattern = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      offset[lane] = 0;
      valid_plan[lane] = 1'b0;
      pattern_mode[lane] = 1'b0;
      expect_invalid[lane] = 1'b0;
      skip_data[lane] = 1'b0;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) previous_known[channel] = 1'b0;
    clear_counts();
    latest_offset = 0;
    cfg = '{ch: '{default: CH_CFG_RESET}, sys: SYS_CFG_RESET};

    // Lock at every reset phase, without skew and with lanes early in either direction
    for (int reset_phase = 0; reset_phase < NUM_SLOTS; reset_phase++) begin
      lock_after_reset(reset_phase, 4'b0000, 120);
      lock_after_reset(reset_phase, 4'b0011, 120);
      lock_after_reset(reset_phase, 4'b1100, 120);
      lock_after_reset(reset_phase, 4'(1 << reset_phase), 120);
      lock_after_reset(reset_phase, ~4'(1 << reset_phase), 120);
    end
    repeat (4) begin
      early = 4'($urandom_range(0, 15));
      lock_after_reset(int'($urandom_range(0, 3)), early, 300);
    end
    $display("lock at every reset phase and skew: done");

    // A marker at a wrong phase after lock flags only its lane, which keeps its lock
    lock_after_reset(1, 4'b0101, 60);
    extra_marker_lane  = 2;
    extra_marker_cycle = cycle + 6;
    while (((extra_marker_cycle - offset[2]) % 4 + 4) % 4 == 0) extra_marker_cycle++;
    wait_cycles(20);
    extra_marker_lane = -1;
    if (align_error !== 4'b0100 || lane_locked !== 4'b1111) begin
      errors++;
      $error("late marker: align_error %b, lane_locked %b", align_error, lane_locked);
    end
    clear_counts();
    wait_cycles(40);
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (valid_seen[lane] != 40) begin
        errors++;
        $error("late marker: lane %0d lost samples (%0d of 40)", lane, valid_seen[lane]);
      end
    end
    $display("late marker: done");

    // REALIGN after the ADC framing moved, acting at every phase of the new framing and
    // with the lane delays changing: the words taken before it acts stay valid, lock comes
    // back on the new framing, and the time code follows the Frame lock rule throughout
    for (int round = 0; round < 2 * NUM_SLOTS * NUM_SLOTS; round++) begin
      relock_case(round % NUM_SLOTS, relock_masks[round%7+round/16],
                  (round / NUM_SLOTS) % NUM_SLOTS);
    end
    for (int length = 1; length <= NUM_SLOTS; length++) begin
      if (cut_seen[length] == 0) begin
        errors++;
        $error("realign: no last old period of %0d cycles", length);
      end
    end
    $display("realign: done, last old periods of 1 to 4 cycles seen %0d %0d %0d %0d times",
             cut_seen[1], cut_seen[2], cut_seen[3], cut_seen[4]);

    // Markers spread over three phases: every lane flags an error and no lock is
    // taken, then lock follows once the framing is mended
    // The framing is set during reset, so that no marker of the old one reaches the lock
    rst_n = 1'b0;
    latest_offset = cycle + 10;
    offset[0] = latest_offset;
    offset[1] = latest_offset - 1;
    offset[2] = latest_offset - 2;
    offset[3] = latest_offset;
    for (int lane = 0; lane < NUM_LANES; lane++) valid_plan[lane] = 1'b1;
    check_index_from_lock = 1'b0;
    index_offset_known = 1'b0;
    wait_cycles(2);
    rst_n = 1'b1;
    wait_cycles(40);
    if (align_error !== 4'b1111 || lane_locked !== '0 || frame_locked !== 1'b0) begin
      errors++;
      $error("spread markers: align_error %b lane_locked %b", align_error, lane_locked);
    end
    set_offsets(latest_offset, 4'b0010);
    clear_counts();
    wait_cycles(60);
    expect_lock("spread markers mended", 4'b0010);
    if (valid_seen[0] < 30) begin
      errors++;
      $error("spread markers mended: %0d samples", valid_seen[0]);
    end
    $display("spread markers: done");

    // One lane loses adc_valid for a while: its samples are invalid and it stays locked
    lock_after_reset(2, 4'b1000, 40);
    check_index_from_lock = 1'b0;
    index_offset_known = 1'b0;
    clear_counts();
    valid_plan[1] = 1'b0;
    wait_cycles(PortLatency + 1);
    expect_invalid[1] = 1'b1;
    wait_cycles(20);
    expect_invalid[1] = 1'b0;
    valid_plan[1] = 1'b1;
    wait_cycles(40);
    if (lane_locked !== '1 || align_error !== '0 || valid_seen[1] < 36 || valid_seen[0] != 64) begin
      errors++;
      $error("valid gap: lane_locked %b, %0d and %0d samples", lane_locked, valid_seen[1],
             valid_seen[0]);
    end
    $display("valid gap: done");

    // Test-pattern mode: the lane's samples are invalid and every mismatch pulses once
    lock_after_reset(0, 4'b0110, 40);
    check_index_from_lock = 1'b0;
    index_offset_known = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      pattern_start[channel]  = int'($urandom_range(0, CodeMax));
      previous_known[channel] = 1'b0;
    end
    pattern_glitch_every = 11;
    pattern_mode[1] = 1'b1;
    pattern_mode[3] = 1'b1;
    skip_data[1] = 1'b1;
    skip_data[3] = 1'b1;
    wait_cycles(8);
    test_pattern = 4'b1010;
    wait_cycles(PortLatency + 1);
    expect_invalid[1] = 1'b1;
    expect_invalid[3] = 1'b1;
    clear_counts();
    pattern_window_start = cycle + 8;
    pattern_window_end   = cycle + 8 + 400;
    wait_cycles(400 + 8 + PortLatency + 4);
    lanes_with_pattern = 0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      if (pattern_pulses[lane] != pattern_sent_errors[lane]) begin
        errors++;
        $error("test pattern: lane %0d counted %0d mismatches, %0d sent", lane,
               pattern_pulses[lane], pattern_sent_errors[lane]);
      end
      if (pattern_mode[lane] && pattern_sent_errors[lane] > 0) lanes_with_pattern++;
      if (!pattern_mode[lane] && valid_seen[lane] < 400) begin
        errors++;
        $error("test pattern: lane %0d lost samples", lane);
      end
    end
    if (lanes_with_pattern != 2) begin
      errors++;
      $error("test pattern: the stimulus sent no mismatches");
    end
    $display("test pattern: %0d and %0d mismatches counted", pattern_pulses[1], pattern_pulses[3]);

    // Leaving test-pattern mode brings the samples back
    test_pattern = '0;
    pattern_mode[1] = 1'b0;
    pattern_mode[3] = 1'b0;
    expect_invalid[1] = 1'b0;
    expect_invalid[3] = 1'b0;
    skip_data[1] = 1'b0;
    skip_data[3] = 1'b0;
    check_from_cycle = cycle + PortLatency + 3;
    clear_counts();
    wait_cycles(40);
    if (valid_seen[1] < 36 || valid_seen[3] < 36) begin
      errors++;
      $error("test pattern off: %0d and %0d samples", valid_seen[1], valid_seen[3]);
    end

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "watchdog");
  end

endmodule
