// Time base unit test: counter, carry, PPS, UTC and burst time tags, close strobes, FIFO overflow
module tb;
  import hdq_pkg::*;

  localparam int unsigned PortLatency = 2;
  // Cycles either side of a FIFO decision in which a departure leaves the model undecided
  localparam int unsigned DecisionDoubt = 2;

  typedef enum int unsigned {
    KIND_CARRY = 0,
    KIND_PPS   = 1,
    KIND_UTC   = 2,
    KIND_BURST = 5
  } kind_e;

  // Order of the packets of one time cycle in the FIFO
  localparam kind_e KindOrder[4] = '{KIND_CARRY, KIND_PPS, KIND_UTC, KIND_BURST};

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  logic                                frame_locked;
  logic               [SLOT_WIDTH-1:0] frame_phase;
  logic                                frame_end;
  logic                                pps_async;
  logic                                utc_valid;
  logic               [          31:0] utc_word;
  hdq_burst_trigger_t                  burst_trigger;
  logic                                burst_enable;
  hdq_command_t                        command;
  hdq_time_t                           time_code;
  logic               [TIME_WIDTH-1:0] time_now;
  logic               [          31:0] pps_period;
  hdq_word_t                           time_word;
  logic                                time_ready;
  logic               [           2:0] time_fifo_drops;

  hdq_timebase #(
      .PORT_LATENCY(PortLatency)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .frame_locked   (frame_locked),
      .frame_phase    (frame_phase),
      .frame_end      (frame_end),
      .pps_async      (pps_async),
      .utc_valid      (utc_valid),
      .utc_word       (utc_word),
      .burst_trigger  (burst_trigger),
      .burst_enable   (burst_enable),
      .time_set       (command.time_set),
      .time_load      (command.time_load),
      .time_code      (time_code),
      .time_now       (time_now),
      .pps_period     (pps_period),
      .time_word      (time_word),
      .time_ready     (time_ready),
      .time_fifo_drops(time_fifo_drops)
  );

  // Reference time at the lane input stage's output
  longint unsigned cycle = 0;
  longint unsigned ref_index = 0;
  logic            ref_started = 1'b0;
  longint unsigned ref_index_at       [longint unsigned];
  int unsigned     ref_phase_at       [longint unsigned];
  int              errors = 0;

  typedef struct {
    kind_e           kind;
    longint unsigned index;
    int unsigned     phase;
    logic            load;
    logic [31:0]     extra;
  } expected_t;

  always @(posedge clk) cycle <= cycle + 1;

  // Phase generator and reference counter. A relock can end the last period of the old
  // grid after cut_length cycles (1 to 3). The stimulus sets it in the period's first
  // cycle, and it clears at the end of that period.
  int unsigned cut_length = 0;

  assign frame_end = frame_phase == 2'd3 || (cut_length != 0 && 32'(frame_phase) == cut_length - 1);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_phase <= '0;
    end else begin
      frame_phase <= frame_end ? '0 : frame_phase + 1'b1;
      if (frame_end) cut_length <= 0;
    end
  end

  // Cuts the next period, from its first cycle
  task automatic cut_next(input int unsigned length);
    while (frame_phase != 2'd3) @(negedge clk);
    @(negedge clk);
    cut_length = length;
  endtask

  always @(negedge clk) begin
    if (rst_n && frame_locked) begin
      ref_index_at[cycle] = ref_index;
      ref_phase_at[cycle] = frame_phase;
      if (time_code.locked) begin
        if (time_code.sample_count != ref_index) begin
          $error("cycle %0d: sample_count %0d, expected %0d", cycle, time_code.sample_count,
                 ref_index);
          errors++;
        end
      end
    end
  end

  // Packets by the cycle whose time they carry
  //
  // PPS and UTC packets take the time of their port cycle plus PortLatency, and a
  // carry takes the first cycle of its new sample. The packets of one such cycle
  // reach the FIFO together, carry first, then PPS, then UTC.
  expected_t arrivals[longint unsigned][$];

  task automatic add_arrival(input longint unsigned at, input kind_e kind, input logic load,
                             input logic [31:0] extra);
    expected_t packet;
    packet.kind  = kind;
    packet.load  = load;
    packet.extra = extra;
    packet.index = 0;
    packet.phase = 0;
    arrivals[at].push_back(packet);
  endtask

  // TIME_SET rule in port cycles. The command is driven after the edge E that completes
  // its write, and the counter takes the value at the first sample whose period starts at
  // port edge E + 2 or later. The time base shows port edge X after edge X + PortLatency.
  typedef struct {
    longint unsigned write_edge;
    longint unsigned value;
  } time_write_t;

  time_write_t time_writes[$];

  always @(posedge clk) begin
    if (rst_n && frame_locked && frame_end) begin
      longint unsigned period_start;
      logic            load;
      longint unsigned load_value;
      period_start = cycle + 1 - PortLatency;
      load = 1'b0;
      while (time_writes.size() != 0 && time_writes[0].write_edge + 2 <= period_start) begin
        load       = 1'b1;
        load_value = time_writes.pop_front().value;
      end
      if (load) begin
        ref_index <= load_value;
        add_arrival(cycle + 1, KIND_CARRY, 1'b1, '0);
      end else if (!ref_started) begin
        ref_started <= 1'b1;
        ref_index   <= 0;
      end else begin
        ref_index <= ref_index + 1;
        if (ref_index[23:0] == 24'hFFFFFF) add_arrival(cycle + 1, KIND_CARRY, 1'b0, '0);
      end
    end
  end

  // FIFO model
  //
  // The packets of cycle t find the places left by the departures up to the end
  // of cycle t. A decision that a departure within DecisionDoubt cycles of t
  // would turn is reported as undecided, so the stimulus keeps the sink still
  // around a full FIFO.
  typedef struct {
    longint unsigned at;
    int unsigned     accepted_before;
    logic            dropped;
  } decision_t;

  expected_t       expected           [$];
  decision_t       decisions          [$];
  longint unsigned departure_at       [$];
  int unsigned     accepted = 0;
  int unsigned     drops_expected = 0;
  int unsigned     drops_seen = 0;
  int unsigned     drop_runs_expected [$];
  int unsigned     drop_runs_seen     [$];

  function automatic int departures_until(input longint at);
    int count = 0;
    foreach (departure_at[i]) if (longint'(departure_at[i]) <= at) count++;
    return count;
  endfunction

  function automatic logic full_at(input int unsigned accepted_before, input longint at);
    return int'(accepted_before) - departures_until(at) >= int'(TIME_FIFO_DEPTH);
  endfunction

  always @(negedge clk) begin
    longint unsigned at;
    int unsigned     cycle_drops;
    expected_t       here        [$];
    expected_t       ordered     [$];
    if (rst_n && cycle >= 1) begin
      at = cycle - 1;
      cycle_drops = 0;
      ordered.delete();
      if (arrivals.exists(at)) begin
        if (!ref_index_at.exists(at)) begin
          $error("cycle %0d: packet before lock", at);
          errors++;
        end
        here = arrivals[at];
        arrivals.delete(at);
        foreach (KindOrder[kind]) begin
          foreach (here[i]) if (here[i].kind == KindOrder[kind]) ordered.push_back(here[i]);
        end
        foreach (ordered[i]) begin
          decision_t decision;
          ordered[i].index = ref_index_at[at];
          ordered[i].phase = ref_phase_at[at];
          if (ordered[i].kind == KIND_PPS && pps_period != ordered[i].extra) begin
            $error("cycle %0d: pps_period %0d, expected %0d", at, pps_period, ordered[i].extra);
            errors++;
          end
          decision.at = at;
          decision.accepted_before = accepted;
          decision.dropped = full_at(accepted, longint'(at));
          decisions.push_back(decision);
          if (decision.dropped) begin
            cycle_drops++;
          end else begin
            accepted++;
            expected.push_back(ordered[i]);
          end
        end
      end
      if (cycle_drops != 0) begin
        drops_expected += cycle_drops;
        drop_runs_expected.push_back(cycle_drops);
      end

      while (decisions.size() != 0 && decisions[0].at + DecisionDoubt < cycle) begin
        decision_t decision;
        decision = decisions.pop_front();
        if (full_at(
                decision.accepted_before, longint'(decision.at) - longint'(DecisionDoubt)
            ) != full_at(
                decision.accepted_before, longint'(decision.at) + longint'(DecisionDoubt)
            )) begin
          $error("cycle %0d: FIFO model undecided, a departure is too close", decision.at);
          errors++;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && time_fifo_drops != 0) begin
      drops_seen += time_fifo_drops;
      drop_runs_seen.push_back(time_fifo_drops);
    end
  end

  // Collector
  logic [31:0] words[$];
  int unsigned ready_percent = 100;

  always @(posedge clk) begin
    if (rst_n && time_word.valid && time_ready) begin
      words.push_back(time_word.data);
      if (time_word.last) begin
        departure_at.push_back(cycle);
        check_packet();
      end
    end
  end

  always @(negedge clk) begin
    time_ready = time_word.valid && ($urandom_range(99) < ready_percent);
  end

  task automatic check_packet();
    expected_t   exp;
    int unsigned kind;
    kind = words[0][28:26];
    if (expected.size() == 0) begin
      $error("unexpected packet type %0d", kind);
      errors++;
      words.delete();
      return;
    end
    exp = expected.pop_front();
    if (kind != exp.kind) begin
      $error("packet type %0d, expected %0d", kind, exp.kind);
      errors++;
    end else if (exp.kind == KIND_CARRY) begin
      if (words.size() != 1 || words[0][23:0] != exp.index[47:24] || words[0][25] != exp.load) begin
        $error("carry %h, expected STime %h load %0d", words[0], exp.index[47:24], exp.load);
        errors++;
      end
    end else begin
      if (words.size() != 3 || words[0][23:0] != exp.index[47:24]
          || words[1] != {4'd0, exp.index[23:0], 4'(exp.phase * 4)} || words[2] != exp.extra) begin
        $error("type %0d words %h %h %h, expected index %h phase %0d extra %h", kind, words[0],
               words[1], words.size() > 2 ? words[2] : 0, exp.index, exp.phase, exp.extra);
        errors++;
      end
    end
    words.delete();
  endtask

  // Stimulus
  //
  // Each task starts at a falling edge. A level set there is sampled at the next
  // rising edge, which is its port cycle.
  longint unsigned last_pps_cycle = 0;
  logic            pps_seen = 1'b0;

  task automatic pps_rise();
    longint unsigned port_cycle;
    port_cycle = cycle + 1;
    pps_async  = 1'b1;
    add_arrival(port_cycle + PortLatency, KIND_PPS, 1'b0,
                pps_seen ? 32'(port_cycle - last_pps_cycle) : 32'd0);
    last_pps_cycle = port_cycle;
    pps_seen = 1'b1;
    fork
      begin
        repeat (4) @(negedge clk);
        pps_async = 1'b0;
      end
    join_none
  endtask

  task automatic pps_pulse();
    @(negedge clk);
    pps_rise();
    repeat (7) @(negedge clk);
  endtask

  task automatic utc_now(input logic [31:0] word);
    utc_valid = 1'b1;
    utc_word  = word;
    add_arrival(cycle + 1 + PortLatency, KIND_UTC, 1'b0, word);
  endtask

  task automatic utc_burst(input int unsigned strobes, input logic [31:0] first_word);
    for (int unsigned strobe = 0; strobe < strobes; strobe++) begin
      utc_now(first_word + strobe);
      @(negedge clk);
    end
    utc_valid = 1'b0;
    utc_word  = $urandom();
  endtask

  task automatic utc_strobe(input logic [31:0] word);
    @(negedge clk);
    utc_burst(1, word);
  endtask

  // A burst trigger in the next port cycle, queued only with BURST_EN set
  int unsigned burst_number = 0;

  task automatic burst_now();
    burst_trigger = '{
        valid: 1'b1,
        number: 8'(burst_number),
        level: 4'($urandom_range(9)),
        range_index: 2'($urandom),
        instances: 4'($urandom)
    };
    burst_number++;
    if (burst_enable) begin
      add_arrival(cycle + 1 + PortLatency, KIND_BURST, 1'b0, {
                  12'd0,
                  burst_trigger.instances,
                  2'd0,
                  burst_trigger.range_index,
                  burst_trigger.level,
                  burst_trigger.number
                  });
    end
    fork
      begin
        @(negedge clk);
        burst_trigger = '0;
        burst_trigger.number = 8'($urandom);
      end
    join_none
  endtask

  // A TIME_SET write that completes at the last edge
  task automatic time_set_now(input longint unsigned value);
    command.time_set  = 1'b1;
    command.time_load = value[47:0];
    time_writes.push_back('{write_edge: cycle, value: value});
    @(negedge clk);
    command.time_set = 1'b0;
  endtask

  task automatic time_set(input longint unsigned value);
    @(negedge clk);
    time_set_now(value);
  endtask

  task automatic wait_drained();
    while (expected.size() != 0 || arrivals.size() != 0 || time_word.valid) @(negedge clk);
  endtask

  // Three negedges before the first cycle of a wrapped sample, a PPS edge or UTC
  // strobe set here shares its time cycle with the carry
  task automatic wait_before_wrap();
    while (!(ref_index[23:0] == 24'hFFFFFF && frame_phase == 2'd1)) @(negedge clk);
  endtask

  task automatic fill_fifo(input int unsigned packets);
    for (int unsigned packet = 0; packet < packets; packet++) begin
      utc_strobe(32'hF000_0000 + 32'(packet));
      @(negedge clk);
    end
    repeat (PortLatency + 4) @(negedge clk);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    frame_locked  = 1'b0;
    pps_async     = 1'b0;
    utc_valid     = 1'b0;
    utc_word      = '0;
    burst_trigger = '0;
    burst_enable  = 1'b1;
    command       = '0;
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    repeat (7) @(negedge clk);
    frame_locked = 1'b1;
    repeat (40) @(negedge clk);

    // PPS at each of the four phases, UTC strobes
    for (int phase = 0; phase < 4; phase++) begin
      while (frame_phase != 2'(phase)) @(negedge clk);
      pps_pulse();
      repeat ($urandom_range(3, 20)) @(negedge clk);
      utc_strobe($urandom());
    end

    // Wrap from a load, with a PPS edge in the wrapping sample
    repeat (20) @(negedge clk);
    wait_drained();
    for (int phase = 0; phase < 4; phase++) begin
      time_set(48'h0000_05FF_FFF8 + 48'(phase) * 48'h0100_0000);
      while (!(ref_index[23:0] == 24'hFFFFFF && frame_phase == 2'(phase))) @(negedge clk);
      pps_pulse();
      repeat (100) @(negedge clk);
      wait_drained();
    end

    // TIME_SET written at each cycle phase, alone and twice in the fastest APB spacing
    for (int phase = 0; phase < 4; phase++) begin
      while (frame_phase != 2'(phase)) @(negedge clk);
      time_set_now(48'h0000_1234_0000 + 48'(phase << 8));
      repeat (12) @(negedge clk);
      while (frame_phase != 2'(phase)) @(negedge clk);
      time_set_now(48'h0000_2345_0000 + 48'(phase << 8));
      repeat (2) @(negedge clk);
      time_set_now(48'h0000_3456_0000 + 48'(phase << 8));
      repeat (20) @(negedge clk);
      wait_drained();
    end
    if (time_writes.size() != 0) begin
      $error("%0d TIME_SET writes never loaded", time_writes.size());
      errors++;
    end

    // Strobes in consecutive cycles, with a PPS edge among them and the sink running
    for (int burst = 0; burst < 4; burst++) begin
      int unsigned strobes;
      int unsigned pps_after;
      strobes   = $urandom_range(2, 24);
      pps_after = $urandom_range(0, strobes - 1);
      @(negedge clk);
      for (int unsigned strobe = 0; strobe < strobes; strobe++) begin
        if (strobe == pps_after) pps_rise();
        utc_now(32'hA000_0000 + 32'(burst << 8) + 32'(strobe));
        @(negedge clk);
      end
      utc_valid = 1'b0;
      repeat (200) @(negedge clk);
      wait_drained();
    end

    // Periods cut to one, two and three cycles, as the last period of the old grid at a
    // relock, with a UTC strobe in every cycle around the cut, PPS edges at each cycle of
    // the cut period, and TIME_SET loads and a wrap taken at a cut period's end
    for (int length = 1; length < 4; length++) begin
      while (frame_phase != 2'd0) @(negedge clk);
      fork
        utc_burst(16, 32'h6000_0000 + 32'(length << 8));
      join_none
      cut_next(length);
      repeat (16) @(negedge clk);
      wait_drained();
      for (int offset = 0; offset < length; offset++) begin
        cut_next(length);
        repeat (offset) @(negedge clk);
        pps_rise();
        repeat (12) @(negedge clk);
        wait_drained();
      end
      time_set(48'h0000_0AFF_FFFE + 48'(length) * 48'h0100_0000);
      cut_next(length);
      repeat (8) @(negedge clk);
      cut_next(length);
      repeat (20) @(negedge clk);
      wait_drained();
    end
    if (time_writes.size() != 0) begin
      $error("%0d TIME_SET writes across cut periods never loaded", time_writes.size());
      errors++;
    end

    // Burst triggers at each phase, one beside a UTC strobe, and one with BURST_EN clear
    for (int phase = 0; phase < 4; phase++) begin
      while (frame_phase != 2'(phase)) @(negedge clk);
      burst_now();
      if (phase == 2) utc_now(32'h5A00_0000);
      @(negedge clk);
      utc_valid = 1'b0;
      repeat ($urandom_range(3, 20)) @(negedge clk);
    end
    burst_enable = 1'b0;
    burst_now();
    @(negedge clk);
    burst_enable = 1'b1;
    repeat (20) @(negedge clk);
    wait_drained();

    // Carry, PPS, UTC and burst in one time cycle, with the sink stalled
    ready_percent = 0;
    time_set(48'h0000_07FF_FFF0);
    repeat (40) @(negedge clk);
    wait_before_wrap();
    pps_rise();
    burst_now();
    utc_burst(3, 32'hB000_0000);
    repeat (20) @(negedge clk);
    ready_percent = 100;
    wait_drained();

    // The same with room for one packet: the carry enters, and PPS and UTC are counted
    ready_percent = 0;
    fill_fifo(TIME_FIFO_DEPTH - 2);
    time_set(48'h0000_08FF_FFF0);
    repeat (40) @(negedge clk);
    wait_before_wrap();
    pps_rise();
    utc_burst(4, 32'hC000_0000);
    repeat (20) @(negedge clk);

    // and with the FIFO full: a load carry, then carry, PPS, UTC and burst all dropped
    time_set(48'h0000_09FF_FFF0);
    repeat (40) @(negedge clk);
    wait_before_wrap();
    pps_rise();
    burst_now();
    utc_burst(2, 32'hD000_0000);
    repeat (20) @(negedge clk);

    // PPS, UTC and burst in one cycle, all dropped
    pps_rise();
    burst_now();
    utc_burst(1, 32'hD100_0000);
    repeat (20) @(negedge clk);
    ready_percent = 60;
    repeat (200) @(negedge clk);
    wait_drained();

    // A long glitch on utc_valid fills the FIFO and runs on past it
    ready_percent = 0;
    fill_fifo(TIME_FIFO_DEPTH - 8);
    @(negedge clk);
    utc_burst(20, 32'hE000_0000);
    repeat (20) @(negedge clk);

    // FIFO overflow by spaced strobes with the sink stalled
    for (int packet = 0; packet < 10; packet++) begin
      utc_strobe(32'(packet));
      repeat (2) @(negedge clk);
    end
    repeat (10) @(negedge clk);
    ready_percent = 60;
    repeat (400) @(negedge clk);
    wait_drained();
    repeat (10) @(negedge clk);

    if (expected.size() != 0) begin
      $error("%0d expected packets missing", expected.size());
      errors++;
    end
    if (drops_seen != drops_expected || drop_runs_seen != drop_runs_expected) begin
      $error("drops %0d in cycles %p, expected %0d in cycles %p", drops_seen, drop_runs_seen,
             drops_expected, drop_runs_expected);
      errors++;
    end
    if (!(2 inside {drop_runs_expected}) || !(3 inside {drop_runs_expected}) ||
        !(4 inside {drop_runs_expected})) begin
      $error("no cycle dropped two, three and four packets: %p", drop_runs_expected);
      errors++;
    end
    $display("%0d packets accepted, %0d dropped in cycles %p", accepted, drops_expected,
             drop_runs_expected);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #2ms;
    $fatal(1, "watchdog");
  end
endmodule
