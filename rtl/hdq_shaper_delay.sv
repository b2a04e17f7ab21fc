// Delay line of one lane, giving every sample its three taps y(n-k), y(n-l) and y(n-k-l).
// Samples are packed eight to a RAM word, in one 64-word ring per channel, and
// each tap keeps the last two words it read in a window of flops. The word being
// filled and the one before it stay in the assembly flops, where short taps find them.
module hdq_shaper_delay
  import hdq_pkg::*;
#(
    parameter int unsigned NUM_TAPS = 3,
    parameter int unsigned POSITION_WIDTH = 9,
    parameter int unsigned DELAY_WIDTH = 9
) (
    input logic clk,
    input logic rst_n,

    // Sample entering the line
    input logic [    SLOT_WIDTH-1:0]                  slot,
    input logic [POSITION_WIDTH-1:0]                  position,
    input logic [  SAMPLE_WIDTH-1:0]                  sample,
    input logic [      NUM_TAPS-1:0][DELAY_WIDTH-1:0] delay,
    input logic [      NUM_TAPS-1:0]                  tap_enable,

    // Taps of that sample, two cycles later, zero where not enabled
    output logic [NUM_TAPS-1:0][SAMPLE_WIDTH-1:0] tap
);

  localparam int unsigned WordSamples = 8;
  localparam int unsigned LaneWidth = $clog2(WordSamples);
  localparam int unsigned WordWidth = POSITION_WIDTH - LaneWidth;
  localparam int unsigned RamDepth = NUM_SLOTS * (2 ** WordWidth);
  localparam int unsigned RamWidth = WordSamples * SAMPLE_WIDTH;
  localparam int unsigned RamAddrWidth = $clog2(RamDepth);
  localparam int unsigned TapWidth = $clog2(NUM_TAPS + 1);
  localparam int unsigned WindowReach = 2 * WordSamples;
  localparam logic [LaneWidth-1:0] WriteLane = LaneWidth'(WordSamples - 1);

  typedef logic [WordSamples-1:0][SAMPLE_WIDTH-1:0] word_t;

  // Access schedule
  //
  // Position n of a channel lives in word n/8, lane n%8, of that channel's ring.
  // Every sample issues at most one RAM access, chosen by its lane, and the RAM
  // sees it four cycles after the sample entered the shaper:
  //
  //   lane 7      write the word the sample completes, from the assembly flops
  //   lane 1/3/5  read one word into the window of tap 0/1/2
  //   even lanes  no access
  //
  // That is 4 writes and 12 reads per 32 cycles. A sample reads for tap i, with
  // delay D and E = max(D, 16), the word (n + 8 - E) / 8 into window slot
  // word%2, and the data is in place for the tap select of sample n+1.
  //
  // Why every tap is served. Sample n needs word W = (n-D)/8. If D <= n%8 + 8,
  // W is the word being filled or the one just completed, and both are in the
  // assembly flops, one buffer per word parity. Otherwise n >= 8W + E. The read
  // that fetches W is issued by the one sample m in [8W+E-8, 8W+E-1] of the
  // tap's lane, so m < n and m >= 8W+8. Its RAM access is at least four cycles
  // after the write of W, which happens at the access of sample 8W+7. The next
  // read into the same slot fetches W+2 at sample m+16 >= 8W+E+8, later than the
  // last use of W at sample 8W+7+D. The ring keeps 64 words and no tap reaches
  // back more than 49, so a word is read before it is overwritten.
  //
  // After a restart only taps with D at most the samples since the restart are
  // enabled. Such a tap reads a word W at or after the restart word, and its
  // fetch m >= 8W+8 comes after the restart, so it used the new delays.

  // Stage 2: where each tap is found
  logic [    SLOT_WIDTH-1:0]                     slot_s2;
  logic [POSITION_WIDTH-1:0]                     position_s2;
  logic [  SAMPLE_WIDTH-1:0]                     sample_s2;
  logic [      NUM_TAPS-1:0]                     enable_s2;
  logic [      NUM_TAPS-1:0]                     from_assembly_s2;
  logic [      NUM_TAPS-1:0][       LaneWidth:0] offset_s2;
  logic [   DELAY_WIDTH-1:0]                     read_reach_s2;

  logic [      NUM_TAPS-1:0][POSITION_WIDTH-1:0] tap_position;
  logic [      NUM_TAPS-1:0]                     from_assembly;
  logic [      TapWidth-1:0]                     read_tap;
  logic [   DELAY_WIDTH-1:0]                     read_delay;
  logic [   DELAY_WIDTH-1:0]                     read_reach;

  assign read_tap = TapWidth'(position[LaneWidth-1:1]);

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      tap_position[i] = position - POSITION_WIDTH'(delay[i]);
      from_assembly[i] = delay[i] <= DELAY_WIDTH'(position[LaneWidth-1:0]) + DELAY_WIDTH'(WordSamples);
    end
    read_delay = '0;
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (read_tap == TapWidth'(i)) begin
        read_delay = delay[i];
      end
    end
    read_reach = (read_delay < DELAY_WIDTH'(WindowReach)) ? DELAY_WIDTH'(WindowReach) : read_delay;
  end

  always_ff @(posedge clk) begin
    slot_s2          <= slot;
    position_s2      <= position;
    sample_s2        <= sample;
    enable_s2        <= tap_enable;
    from_assembly_s2 <= from_assembly;
    read_reach_s2    <= read_reach;
    for (int i = 0; i < NUM_TAPS; i++) begin
      offset_s2[i] <= tap_position[i][LaneWidth:0];
    end
  end

  // Assembly and window flops
  word_t                assembly [NUM_SLOTS][       2];
  word_t                window   [NUM_SLOTS][NUM_TAPS] [2];

  // Stage 3: tap select and word assembly
  word_t [NUM_TAPS-1:0] tap_word;

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (from_assembly_s2[i]) begin
        tap_word[i] = assembly[slot_s2][offset_s2[i][LaneWidth]];
      end else begin
        tap_word[i] = window[slot_s2][i][offset_s2[i][LaneWidth]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      tap[i] <= enable_s2[i] ? tap_word[i][offset_s2[i][LaneWidth-1:0]] : '0;
    end
    assembly[slot_s2][position_s2[LaneWidth]][position_s2[LaneWidth-1:0]] <= sample_s2;
  end

  // Stage 3: RAM access of the sample
  logic [POSITION_WIDTH-1:0] read_start;
  logic [TapWidth-1:0] read_tap_s2;
  logic is_read;
  logic is_write;

  logic read_s3;
  logic write_s3;
  logic [SLOT_WIDTH-1:0] access_slot_s3;
  logic [WordWidth-1:0] access_word_s3;
  logic [TapWidth-1:0] access_tap_s3;

  assign read_tap_s2 = TapWidth'(position_s2[LaneWidth-1:1]);
  assign read_start = position_s2 + POSITION_WIDTH'(WordSamples) - POSITION_WIDTH'(read_reach_s2);
  assign is_write = position_s2[LaneWidth-1:0] == WriteLane;
  assign is_read = position_s2[0] && !is_write;

  logic unused_read_lane;
  assign unused_read_lane = ^read_start[LaneWidth-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s3  <= 1'b0;
      write_s3 <= 1'b0;
    end else begin
      read_s3  <= is_read;
      write_s3 <= is_write;
    end
  end

  always_ff @(posedge clk) begin
    access_slot_s3 <= slot_s2;
    access_tap_s3 <= read_tap_s2;
    access_word_s3 <= is_write ? position_s2[POSITION_WIDTH-1:LaneWidth] :
        read_start[POSITION_WIDTH-1:LaneWidth];
  end

  // Stage 4: RAM request
  logic ram_ce_s4;
  logic ram_we_s4;
  logic [RamAddrWidth-1:0] ram_addr_s4;
  logic [RamWidth-1:0] ram_wdata_s4;
  logic [RamWidth-1:0] ram_rdata;
  logic [SLOT_WIDTH-1:0] read_slot_s4;
  logic [TapWidth-1:0] read_tap_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ram_ce_s4 <= 1'b0;
      ram_we_s4 <= 1'b0;
    end else begin
      ram_ce_s4 <= read_s3 || write_s3;
      ram_we_s4 <= write_s3;
    end
  end

  always_ff @(posedge clk) begin
    ram_addr_s4  <= {access_slot_s3, access_word_s3};
    read_slot_s4 <= access_slot_s3;
    read_tap_s4  <= access_tap_s3;
    if (write_s3) begin
      ram_wdata_s4 <= assembly[access_slot_s3][access_word_s3[0]];
    end
  end

  hdq_ram_sp #(
      .DEPTH(RamDepth),
      .WIDTH(RamWidth)
  ) u_ram (
      .clk  (clk),
      .ce   (ram_ce_s4),
      .we   (ram_we_s4),
      .addr (ram_addr_s4),
      .wdata(ram_wdata_s4),
      .rdata(ram_rdata)
  );

  // Stage 5: read data into the tap window
  logic                  fill_s5;
  logic [SLOT_WIDTH-1:0] fill_slot_s5;
  logic [  TapWidth-1:0] fill_tap_s5;
  logic                  fill_parity_s5;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_s5 <= 1'b0;
    end else begin
      fill_s5 <= ram_ce_s4 && !ram_we_s4;
    end
  end

  always_ff @(posedge clk) begin
    fill_slot_s5   <= read_slot_s4;
    fill_tap_s5    <= read_tap_s4;
    fill_parity_s5 <= ram_addr_s4[0];
    if (fill_s5) begin
      window[fill_slot_s5][fill_tap_s5[1:0]][fill_parity_s5] <= ram_rdata;
    end
  end

`ifndef SYNTHESIS
  // Sample numbers shadow every stored sample, so that each enabled tap can be
  // checked to hold exactly the sample D positions before its own.
  localparam longint unsigned RingDepth = 2 ** POSITION_WIDTH;

  longint unsigned count_base;
  longint unsigned last_position;
  longint unsigned count_s1;
  longint unsigned count_s2;
  longint unsigned assembly_count[NUM_SLOTS][2][WordSamples];
  longint unsigned ram_count[RamDepth][WordSamples];
  longint unsigned write_count_s4[WordSamples];
  longint unsigned read_count_s5[WordSamples];
  longint unsigned window_count[NUM_SLOTS][NUM_TAPS][2][WordSamples];
  longint unsigned tap_count[NUM_TAPS];
  logic [NUM_TAPS-1:0][DELAY_WIDTH-1:0] delay_s2;

  assign count_s1 = count_base + ((longint'(position) < last_position) ? RingDepth : 0) +
      longint'(position) + 1;

  always @(posedge clk) begin
    if (longint'(position) < last_position) count_base <= count_base + RingDepth;
    last_position <= longint'(position);
    count_s2 <= count_s1;
    delay_s2 <= delay;
    assembly_count[slot_s2][position_s2[LaneWidth]][position_s2[LaneWidth-1:0]] <= count_s2;
    if (write_s3) write_count_s4 <= assembly_count[access_slot_s3][access_word_s3[0]];
    if (ram_ce_s4 && ram_we_s4) ram_count[ram_addr_s4] <= write_count_s4;
    if (ram_ce_s4 && !ram_we_s4) read_count_s5 <= ram_count[ram_addr_s4];
    if (fill_s5) window_count[fill_slot_s5][fill_tap_s5[1:0]][fill_parity_s5] <= read_count_s5;
  end

  always_comb begin
    for (int i = 0; i < NUM_TAPS; i++) begin
      if (from_assembly_s2[i]) begin
        tap_count[i] = assembly_count[slot_s2][offset_s2[i][LaneWidth]][offset_s2[i][LaneWidth-1:0]];
      end else begin
        tap_count[i] = window_count[slot_s2][i][offset_s2[i][LaneWidth]][offset_s2[i][LaneWidth-1:0]];
      end
    end
  end

  for (genvar i = 0; i < NUM_TAPS; i++) begin : g_tap_check
    a_tap_sample :
    assert property (@(posedge clk) disable iff (!rst_n)
        enable_s2[i] |-> tap_count[i] == count_s2 - longint'(delay_s2[i]))
    else $error("hdq_shaper_delay: tap %0d holds sample %0d", i, $sampled(tap_count[i]));

    c_tap_assembly :
    cover property (@(posedge clk) disable iff (!rst_n) enable_s2[i] && from_assembly_s2[i]);
    c_tap_window :
    cover property (@(posedge clk) disable iff (!rst_n) enable_s2[i] && !from_assembly_s2[i]);
  end

  // One access per cycle, never on an even lane
  a_access_lane :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_s3 && write_s3))
  else $error("hdq_shaper_delay: read and write in one cycle");

  a_window_tap :
  assert property (@(posedge clk) disable iff (!rst_n) fill_s5 |-> 32'(fill_tap_s5) < NUM_TAPS)
  else $error("hdq_shaper_delay: read for a tap that does not exist");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({read_s3, write_s3, ram_ce_s4}))
  else $error("hdq_shaper_delay: unknown access control");
`endif

endmodule
