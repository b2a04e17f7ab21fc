// Windows of levels 0 to 9 for every instance and band, one stored half sum a level.
// The counts of a bin load the level-0 windows when the pass starts. A step of level t adds
// the level's half sum to the window in place and stores the old window, level t - 1, as the
// new half sum, the low 13 bits in one cycle and the high bits with the carry in the next.
// The sequencer steps the levels in increasing order, so the window register holds level t
// from its step until the step of level t + 1, and level 0 holds the plain counts of the bin
// until level 1 steps.
module hdq_burst_windows
  import hdq_pkg::*;
  import hdq_burst_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                                           enable,
    input logic                                                           load,
    input logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][BIN_COUNT_WIDTH-1:0] counts,

    input logic                         step,
    input logic                         step_high,
    input logic [BURST_LEVEL_WIDTH-1:0] step_level,

    output logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][WINDOW_WIDTH-1:0] window
);

  localparam int unsigned LowWidth = (WINDOW_WIDTH + 1) / 2;
  localparam int unsigned HighWidth = WINDOW_WIDTH - LowWidth;

  typedef logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][WINDOW_WIDTH-1:0] window_set_t;

  // Half sum of the stepping level, zero for every other level
  window_set_t [BURST_LEVELS-1:0] half_pick;
  window_set_t                    half_step;

  assign half_pick[0] = '0;

  for (genvar level = 1; level < BURST_LEVELS; level++) begin : g_level
    localparam int unsigned HalfWidth = BIN_COUNT_WIDTH + level - 1;

    logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0][HalfWidth-1:0] half;
    logic                                                     selected;

    assign selected = step_level == BURST_LEVEL_WIDTH'(level);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        half <= '0;
      end else if (!enable) begin
        half <= '0;
      end else if (step && selected) begin
        for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
          for (int band = 0; band < BURST_BANDS; band++) begin
            if (step_high) begin
              half[instance_index][band][HalfWidth-1:LowWidth] <=
                  window[instance_index][band][HalfWidth-1:LowWidth];
            end else begin
              half[instance_index][band][LowWidth-1:0] <= window[instance_index][band][LowWidth-1:0];
            end
          end
        end
      end
    end

    always_comb begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int band = 0; band < BURST_BANDS; band++) begin
          half_pick[level][instance_index][band] =
              selected ? WINDOW_WIDTH'(half[instance_index][band]) : '0;
        end
      end
    end
  end

  always_comb begin
    half_step = '0;
    for (int level = 0; level < BURST_LEVELS; level++) begin
      half_step = half_step | half_pick[level];
    end
  end

  // Window register, and the carry of each low half
  logic [NUM_INSTANCES-1:0][BURST_BANDS-1:0] carry;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window <= '0;
      carry  <= '0;
    end else if (!enable) begin
      window <= '0;
      carry  <= '0;
    end else if (load) begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int band = 0; band < BURST_BANDS; band++) begin
          window[instance_index][band] <= WINDOW_WIDTH'(counts[instance_index][band]);
        end
      end
    end else if (step && step_high) begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int band = 0; band < BURST_BANDS; band++) begin
          window[instance_index][band][WINDOW_WIDTH-1:LowWidth] <=
              window[instance_index][band][WINDOW_WIDTH-1:LowWidth] +
              half_step[instance_index][band][WINDOW_WIDTH-1:LowWidth] +
              HighWidth'(carry[instance_index][band]);
        end
      end
    end else if (step) begin
      for (int instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin
        for (int band = 0; band < BURST_BANDS; band++) begin
          {carry[instance_index][band], window[instance_index][band][LowWidth-1:0]} <=
              (LowWidth + 1)'(window[instance_index][band][LowWidth-1:0]) +
              (LowWidth + 1)'(half_step[instance_index][band][LowWidth-1:0]);
        end
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  a_step_level :
  assert property (@(posedge clk) disable iff (!rst_n)
      step |-> step_level != '0 && 32'(step_level) < BURST_LEVELS)
  else $error("hdq_burst_windows: step of level %0d", step_level);

  a_load_alone :
  assert property (@(posedge clk) disable iff (!rst_n) !(load && step))
  else $error("hdq_burst_windows: load and step in one cycle");

  a_step_pairs :
  assert property (@(posedge clk) disable iff (!rst_n || !enable)
      step && !step_high |=> step && step_high && $stable(
      step_level
  ))
  else $error("hdq_burst_windows: low half of a step without its high half");

  // A level-t window is the sum of 2^t counts and never carries out of its width
  for (genvar instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin : g_width
    for (genvar band = 0; band < BURST_BANDS; band++) begin : g_band
      a_window_no_wrap :
      assert property (@(posedge clk) disable iff (!rst_n || !enable)
          step && !step_high |-> {1'b0, window[instance_index][band]} +
          (WINDOW_WIDTH + 1)'(half_step[instance_index][band]) < (1 << WINDOW_WIDTH))
      else $error("hdq_burst_windows: window of stream %0d.%0d wrapped", instance_index, band);
    end
  end

  // The window stored as a half sum is the level t - 1 window, which fits its width
  for (genvar level = 1; level < BURST_LEVELS; level++) begin : g_half_fit
    localparam int unsigned HalfWidth = BIN_COUNT_WIDTH + level - 1;

    for (genvar instance_index = 0; instance_index < NUM_INSTANCES; instance_index++) begin : g_fit
      for (genvar band = 0; band < BURST_BANDS; band++) begin : g_band
        a_half_fits :
        assert property (@(posedge clk) disable iff (!rst_n || !enable)
            step && step_high && step_level == BURST_LEVEL_WIDTH'(level) |->
            (window[instance_index][band] >> HalfWidth) == '0)
        else
          $error(
              "hdq_burst_windows: level %0d window of stream %0d.%0d too wide to store",
              level - 1,
              instance_index,
              band
          );
      end
    end
  end
`endif

  if (LowWidth >= BIN_COUNT_WIDTH) begin : g_split_check
    $error("hdq_burst_windows: the low half must be narrower than every half sum");
  end

endmodule
