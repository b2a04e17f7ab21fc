// Unit testbench of the event buffer: random traffic against queue models, directed list
// corners, SECDED errors injected into the RAM models, flush and reset under traffic
module tb;
  import hdq_pkg::*;

  localparam int unsigned Entries = BUFFER_ENTRIES;
  localparam int unsigned Channels = NUM_CHANNELS;
  localparam int unsigned CountWidth = $clog2(Entries) + 1;
  localparam int unsigned RandomCycles = 40_000;

  typedef enum int {
    DRIVE_IDLE,
    DRIVE_RANDOM,
    DRIVE_DIRECTED
  } drive_e;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  hdq_enq_req_t enq_req;
  hdq_deq_req_t deq_req;
  hdq_deq_rsp_t deq_rsp;
  logic enq_ready;
  logic deq_ready;
  logic flush;
  logic ready;
  logic list_reset;
  logic [SINGLE_ERROR_WIDTH-1:0] single_errors;
  logic double_error;
  logic [CountWidth-1:0] free_count;
  logic [Channels-1:0][CountWidth-1:0] list_count;

  always #5 clk = !clk;

  hdq_evbuf #(
      .ENTRIES  (Entries),
      .CHANNELS (Channels),
      .enq_req_t(hdq_enq_req_t),
      .deq_req_t(hdq_deq_req_t),
      .deq_rsp_t(hdq_deq_rsp_t)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .enq_req      (enq_req),
      .enq_ready    (enq_ready),
      .deq_req      (deq_req),
      .deq_ready    (deq_ready),
      .deq_rsp      (deq_rsp),
      .flush        (flush),
      .ready        (ready),
      .free_count   (free_count),
      .list_count   (list_count),
      .list_reset   (list_reset),
      .single_errors(single_errors),
      .double_error (double_error)
  );

  // Queue model
  logic [EVENT_WIDTH-1:0] model_queue[Channels][$];
  logic [EVENT_WIDTH-1:0] expected_data[$];
  int expected_channel[$];
  logic expected_bad[$];
  logic [EVENT_WIDTH-1:0] poisoned[$];
  int errors = 0;
  int serial = 0;
  int cycle = 0;
  int enqueued = 0;
  int dequeued = 0;
  int responses = 0;
  int singles_seen = 0;
  int most_singles = 0;
  int doubles_seen = 0;
  int list_resets_seen = 0;
  int last_deq_cycle = -10;
  int last_deq_channel = -1;
  int back_to_back = 0;

  // Stimulus controls, set by the test sequence
  drive_e drive_mode = DRIVE_IDLE;
  int enq_percent = 50;
  int deq_percent = 50;
  int directed_enq_channel = -1;
  int directed_deq_channel = -1;
  bit flush_now = 1'b0;

  function automatic logic [EVENT_WIDTH-1:0] make_event(int channel);
    hdq_event_t event_data;
    event_data = '0;
    event_data.channel = CHANNEL_WIDTH'(channel);
    event_data.event_class = event_class_e'($urandom_range(0, 2));
    event_data.payload = 17'($urandom);
    event_data.stime_lsb = 4'($urandom);
    event_data.ptime = HALF_TIME_WIDTH'(serial);
    event_data.fraction = 4'($urandom);
    serial++;
    return event_data;
  endfunction

  function automatic bit is_poisoned(logic [EVENT_WIDTH-1:0] data);
    foreach (poisoned[index]) begin
      if (poisoned[index] == data) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void clear_model();
    for (int channel = 0; channel < Channels; channel++) begin
      model_queue[channel].delete();
    end
    expected_data.delete();
    expected_channel.delete();
    expected_bad.delete();
  endfunction

  function automatic int nonempty_channel();
    int candidates[$];
    for (int channel = 0; channel < Channels; channel++) begin
      if (model_queue[channel].size() != 0) begin
        candidates.push_back(channel);
      end
    end
    if (candidates.size() == 0) begin
      return -1;
    end
    return candidates[$urandom_range(0, candidates.size()-1)];
  endfunction

  // Scoreboard and driver, on the rising edge with the values before it
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_model();
      enq_req <= '0;
      deq_req <= '0;
      flush   <= 1'b0;
    end else begin
      bit enq_fire;
      bit deq_fire;
      int channel;
      cycle++;
      enq_fire = enq_req.valid && enq_ready;
      deq_fire = deq_req.valid && deq_ready;

      if (!ready && (enq_fire || deq_fire)) begin
        $error("access accepted while the buffer was not ready");
        errors++;
      end
      singles_seen += int'(single_errors);
      if (int'(single_errors) > most_singles) most_singles = int'(single_errors);
      if (double_error) doubles_seen++;

      // Responses of the cycle
      if (deq_rsp.valid) begin
        responses++;
        if (expected_data.size() == 0) begin
          $error("response with none expected (channel %0d)", deq_rsp.channel);
          errors++;
        end else begin
          logic [EVENT_WIDTH-1:0] data;
          int rsp_channel;
          logic bad;
          data = expected_data.pop_front();
          rsp_channel = expected_channel.pop_front();
          bad = expected_bad.pop_front();
          if (32'(deq_rsp.channel) != rsp_channel) begin
            $error("response channel %0d, expected %0d", deq_rsp.channel, rsp_channel);
            errors++;
          end
          if (deq_rsp.uncorrectable != bad) begin
            $error("uncorrectable %0b, expected %0b", deq_rsp.uncorrectable, bad);
            errors++;
          end
          if (!bad && deq_rsp.event_data != data) begin
            $error("response data %h, expected %h", deq_rsp.event_data, data);
            errors++;
          end
        end
      end

      // A list reset or flush removes everything not yet answered
      if (list_reset) begin
        list_resets_seen++;
        clear_model();
      end
      if (flush) begin
        clear_model();
      end

      if (enq_fire) begin
        model_queue[enq_req.channel].push_back(enq_req.event_data);
        enqueued++;
      end
      if (deq_fire) begin
        logic [EVENT_WIDTH-1:0] data;
        data = model_queue[deq_req.channel].pop_front();
        expected_data.push_back(data);
        expected_channel.push_back(int'(deq_req.channel));
        expected_bad.push_back(is_poisoned(data));
        dequeued++;
        if (cycle - last_deq_cycle == 2 && int'(deq_req.channel) == last_deq_channel) begin
          back_to_back++;
        end
        last_deq_cycle   = cycle;
        last_deq_channel = int'(deq_req.channel);
      end

      // Lengths against the model, after this edge's moves
      for (int index = 0; index < Channels; index++) begin
        int moved;
        moved = (enq_fire && enq_req.channel == CHANNEL_WIDTH'(index)) ? 1 : 0;
        moved -= (deq_fire && deq_req.channel == CHANNEL_WIDTH'(index)) ? 1 : 0;
        if (ready && !flush && !list_reset &&
            int'(list_count[index]) + moved != model_queue[index].size()) begin
          $error("channel %0d list length %0d, model %0d", index, list_count[index] + moved,
                 model_queue[index].size());
          errors++;
        end
      end

      // Next requests
      flush <= flush_now;
      flush_now = 1'b0;
      if (enq_fire || !enq_req.valid) begin
        enq_req <= '0;
        if (drive_mode == DRIVE_RANDOM && $urandom_range(0, 99) < enq_percent) begin
          channel = $urandom_range(0, Channels - 1);
          enq_req.valid <= 1'b1;
          enq_req.channel <= CHANNEL_WIDTH'(channel);
          enq_req.event_data <= make_event(channel);
        end else if (drive_mode == DRIVE_DIRECTED && directed_enq_channel >= 0) begin
          enq_req.valid <= 1'b1;
          enq_req.channel <= CHANNEL_WIDTH'(directed_enq_channel);
          enq_req.event_data <= make_event(directed_enq_channel);
          directed_enq_channel = -1;
        end
      end
      deq_req <= '0;
      if (drive_mode == DRIVE_RANDOM && $urandom_range(0, 99) < deq_percent) begin
        channel = nonempty_channel();
        if (channel >= 0) begin
          deq_req.valid   <= 1'b1;
          deq_req.channel <= CHANNEL_WIDTH'(channel);
        end
      end else if (drive_mode == DRIVE_DIRECTED && directed_deq_channel >= 0 &&
                   model_queue[directed_deq_channel].size() != 0) begin
        deq_req.valid   <= 1'b1;
        deq_req.channel <= CHANNEL_WIDTH'(directed_deq_channel);
      end
    end
  end

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_ready();
    int waited;
    waited = 0;
    while (!ready) begin
      @(posedge clk);
      waited++;
      if (waited > 2 * Entries) begin
        $error("buffer not ready after %0d cycles", waited);
        errors++;
        break;
      end
    end
  endtask

  task automatic drain();
    drive_mode  = DRIVE_RANDOM;
    enq_percent = 0;
    deq_percent = 100;
    while (nonempty_channel() >= 0 || expected_data.size() != 0) begin
      @(posedge clk);
    end
    wait_cycles(4);
    drive_mode = DRIVE_IDLE;
  endtask

  task automatic enqueue_directed(int channel, int count);
    drive_mode = DRIVE_DIRECTED;
    repeat (count) begin
      directed_enq_channel = channel;
      while (directed_enq_channel >= 0 || enq_req.valid) @(posedge clk);
    end
    wait_cycles(2);
    drive_mode = DRIVE_IDLE;
  endtask

  // Address of a queued event in the data RAM
  function automatic int find_entry(logic [EVENT_WIDTH-1:0] data);
    for (int addr = 0; addr < Entries; addr++) begin
      if (u_dut.u_data_ram.mem[addr][EVENT_WIDTH-1:0] == data) begin
        return addr;
      end
    end
    return -1;
  endfunction

  // Reset lasts a few cycles and is released away from the clock edge
  task automatic apply_reset();
    #2 rst_n = 1'b0;
    wait_cycles(3);
    #2 rst_n = 1'b1;
  endtask

  initial begin
    int rebuild_cycles;
    int singles_expected;
    int doubles_expected;
    int resets_expected;
    int addr;
    int first_accept;

    // Reset and rebuild, with an enqueue waiting from the first cycle
    apply_reset();
    drive_mode = DRIVE_DIRECTED;
    directed_enq_channel = 1;
    rebuild_cycles = 0;
    forever begin
      @(negedge clk);
      if (ready) break;
      rebuild_cycles++;
    end
    if (rebuild_cycles != Entries) begin
      $error("rebuild took %0d cycles, expected %0d", rebuild_cycles, Entries);
      errors++;
    end
    if (free_count != CountWidth'(Entries) && !(free_count == CountWidth'(Entries - 1))) begin
      $error("free count %0d after rebuild", free_count);
      errors++;
    end
    first_accept = cycle;
    while (enq_req.valid) @(posedge clk);
    if (cycle - first_accept > 4) begin
      $error("first enqueue after rebuild waited %0d cycles", cycle - first_accept);
      errors++;
    end
    drain();

    // Random traffic with flushes
    drive_mode  = DRIVE_RANDOM;
    enq_percent = 60;
    deq_percent = 45;
    for (int step = 0; step < RandomCycles; step++) begin
      @(posedge clk);
      if (step % 10_000 == 5_000) begin
        flush_now = 1'b1;
        @(posedge clk);
        wait_ready();
      end
      if (step == RandomCycles / 2) begin
        enq_percent = 40;
        deq_percent = 60;
      end
    end
    drain();
    if (free_count != CountWidth'(Entries)) begin
      $error("free count %0d after draining", free_count);
      errors++;
    end

    // Fill the whole buffer once
    drive_mode  = DRIVE_RANDOM;
    enq_percent = 100;
    deq_percent = 0;
    while (free_count != '0) @(posedge clk);
    wait_cycles(8);
    if (enq_ready) begin
      $error("enqueue ready with no free entry");
      errors++;
    end
    drain();

    // Back-to-back dequeues of one channel
    enqueue_directed(3, 12);
    back_to_back = 0;
    drive_mode = DRIVE_DIRECTED;
    directed_deq_channel = 3;
    while (model_queue[3].size() != 0) @(posedge clk);
    directed_deq_channel = -1;
    wait_cycles(4);
    if (back_to_back < 10) begin
      $error("only %0d back-to-back dequeues of one channel", back_to_back);
      errors++;
    end
    drive_mode = DRIVE_IDLE;

    // Enqueue to a channel whose last entry is being dequeued, and the reverse
    for (int round = 0; round < 8; round++) begin
      enqueue_directed(5, 1);
      drive_mode = DRIVE_DIRECTED;
      while (deq_ready) @(posedge clk);
      directed_deq_channel = 5;
      directed_enq_channel = 5;
      wait_cycles(round % 3 + 1);
      directed_deq_channel = -1;
      while (directed_enq_channel >= 0 || enq_req.valid) @(posedge clk);
      directed_deq_channel = 5;
      while (model_queue[5].size() != 0) @(posedge clk);
      directed_deq_channel = -1;
      wait_cycles(4);
    end
    drive_mode = DRIVE_IDLE;
    drain();

    // Single-bit errors in data, link and free words are corrected, and every word counts,
    // two in the cycle of a dequeue whose data and link words both had one
    singles_seen = 0;
    doubles_seen = 0;
    most_singles = 0;
    singles_expected = 0;
    enqueue_directed(7, 6);
    for (int index = 0; index < 5; index++) begin
      addr = find_entry(model_queue[7][index]);
      u_dut.u_data_ram.mem[addr][index*13] ^= 1'b1;
      u_dut.u_link_ram.mem[addr][index*3] ^= 1'b1;
      singles_expected += 2;
    end
    drain();
    if (singles_seen != singles_expected || most_singles != 2) begin
      $error("%0d single errors counted, at most %0d in a cycle, expected %0d and 2", singles_seen,
             most_singles, singles_expected);
      errors++;
    end

    // The free word read by the next prefetch
    addr = int'(u_dut.free_read_ptr);
    u_dut.u_free_ram.mem[addr][addr%18] ^= 1'b1;
    singles_expected++;
    enqueue_directed(3, 2);
    drain();
    if (singles_seen != singles_expected) begin
      $error("%0d single errors counted after a free word flip, expected %0d", singles_seen,
             singles_expected);
      errors++;
    end

    for (int addr_index = 0; addr_index < Entries; addr_index++) begin
      u_dut.u_free_ram.mem[addr_index][addr_index%18] ^= 1'b1;
    end
    drain();
    drive_mode  = DRIVE_RANDOM;
    enq_percent = 50;
    deq_percent = 50;
    wait_cycles(40);
    drain();
    if (singles_seen < singles_expected + 5) begin
      $error("%0d single errors counted, expected at least %0d", singles_seen,
             singles_expected + 5);
      errors++;
    end
    if (doubles_seen != 0) begin
      $error("%0d double errors counted from single flips", doubles_seen);
      errors++;
    end

    // A double-bit data error marks the response uncorrectable and keeps the list
    enqueue_directed(9, 4);
    addr = find_entry(model_queue[9][1]);
    poisoned.push_back(model_queue[9][1]);
    u_dut.u_data_ram.mem[addr][4] ^= 1'b1;
    u_dut.u_data_ram.mem[addr][40] ^= 1'b1;
    doubles_expected = doubles_seen + 1;
    drain();
    if (doubles_seen != doubles_expected || list_resets_seen != 0) begin
      $error("data double error: %0d doubles, %0d list resets", doubles_seen, list_resets_seen);
      errors++;
    end

    // A double-bit link error empties every list and rebuilds
    enqueue_directed(2, 5);
    enqueue_directed(11, 3);
    addr = find_entry(model_queue[2][2]);
    u_dut.u_link_ram.mem[addr][1] ^= 1'b1;
    u_dut.u_link_ram.mem[addr][9] ^= 1'b1;
    resets_expected = list_resets_seen + 1;
    drive_mode = DRIVE_DIRECTED;
    directed_deq_channel = 2;
    while (list_resets_seen != resets_expected) @(posedge clk);
    directed_deq_channel = -1;
    wait_cycles(2);
    if (ready || list_count != '0) begin
      $error("lists not emptied by a link error");
      errors++;
    end
    wait_ready();
    drain();

    // A double-bit free word does the same at its prefetch
    enqueue_directed(4, 2);
    addr = int'(u_dut.free_read_ptr);
    u_dut.u_free_ram.mem[addr][0] ^= 1'b1;
    u_dut.u_free_ram.mem[addr][5] ^= 1'b1;
    resets_expected = list_resets_seen + 1;
    enqueue_directed(4, 3);
    wait_cycles(4);
    if (list_resets_seen != resets_expected) begin
      $error("no list reset after a free double error");
      errors++;
    end
    wait_ready();
    drain();

    // Reset in mid-traffic, then traffic again
    drive_mode  = DRIVE_RANDOM;
    enq_percent = 60;
    deq_percent = 40;
    wait_cycles(3_000);
    apply_reset();
    if (ready) begin
      $error("ready right after reset");
      errors++;
    end
    wait_ready();
    wait_cycles(3_000);
    drain();

    if (enqueued < 10_000 || responses < 10_000) begin
      $error("too little traffic: %0d enqueued, %0d responses", enqueued, responses);
      errors++;
    end
    $display("enqueued %0d, dequeued %0d, responses %0d, single %0d, double %0d, list resets %0d",
             enqueued, dequeued, responses, singles_seen, doubles_seen, list_resets_seen);
    if (errors != 0) begin
      $fatal(1, "TEST FAILED: %0d errors", errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  // Watchdog
  initial begin
    #100_000_000;
    $fatal(1, "TEST FAILED: watchdog");
  end

endmodule
