// ADC deserializer model replaying the generated sample file
module hdq_tb_adc
  import hdq_tb_pkg::*;
(
    input  logic                                 clk,
    input  longint unsigned                      cycle,
    output logic            [NumLanes-1:0][13:0] adc_data,
    output logic            [NumLanes-1:0]       adc_ovr,
    output logic            [NumLanes-1:0]       adc_frame,
    output logic            [NumLanes-1:0]       adc_valid
);
  timeunit 1ns; timeprecision 1ps;

  localparam int HistoryPeriods = 4;
  localparam int MaxSkew = 3;

  // Initialised at declaration, because the testbench opens the file from its own
  // initial block at time zero and an initial block here could run after it
  int file = 0;
  bit file_done = 1'b1;
  longint periods_read = 0;
  logic [PeriodBits-1:0] history[HistoryPeriods];

  int skew[NumLanes] = '{default: 0};
  longint gap_start[NumLanes] = '{default: -1};
  longint gap_end[NumLanes] = '{default: -1};
  int errors = 0;

  initial begin
    adc_data  = '0;
    adc_ovr   = '0;
    adc_frame = '0;
    adc_valid = '0;
  end

  // sample file
  function automatic bit open(input string path);
    file = $fopen(path, "rb");
    file_done = (file == 0);
    periods_read = 0;
    if (file != 0) read_period();
    return file != 0;
  endfunction

  // The file holds one record per sample period, 16 big-endian 16-bit words
  // in channel order, each the 14-bit code with the over-range bit at 14.
  function automatic void read_period();
    logic [PeriodBits-1:0] record;
    int count;
    if (file_done) return;
    count = $fread(record, file);
    if (count == PeriodBits / 8) begin
      history[int'(periods_read%HistoryPeriods)] = record;
      periods_read++;
    end else begin
      if (count != 0) begin
        $error("adc: sample file ends inside a record (%0d bytes)", count);
        errors++;
      end
      file_done = 1;
      $fclose(file);
    end
  endfunction

  // Before the first period the first is repeated, and after the last the last.
  function automatic logic [15:0] sample_word(input longint period, input int channel);
    logic [PeriodBits-1:0] record;
    longint index;
    if (periods_read == 0) return 16'h0;
    index = period;
    if (index < 0) index = 0;
    if (index > periods_read - 1) index = periods_read - 1;
    record = history[int'(index%HistoryPeriods)];
    return record[PeriodBits-1-16*channel-:16];
  endfunction

  function automatic void set_skew(input int lane, input int cycles);
    if (cycles < 0 || cycles > MaxSkew) begin
      $error("adc: skew %0d out of range on lane %0d", cycles, lane);
      errors++;
      return;
    end
    skew[lane] = cycles;
  endfunction

  // adc_valid low on the lane from edge start for length edges
  function automatic void set_gap(input int lane, input longint start, input longint length);
    gap_start[lane] = start;
    gap_end[lane]   = start + length;
  endfunction

  function automatic longint periods_available();
    return periods_read;
  endfunction

  // Values driven at edge n are captured by the design at edge n+1, so lane L
  // is captured with slot s of period p at edge 4p+s+skew[L]. In a gap the
  // lane drives zero data, no frame marker and no valid.
  always @(posedge clk) begin
    longint capture;
    longint period;
    int slot;
    logic [15:0] word;

    // keep one period ahead of the least skewed lane
    while (!file_done && periods_read <= longint'(cycle >> 2) + 1) read_period();

    capture = longint'(cycle) + 1;
    for (int lane = 0; lane < NumLanes; lane++) begin
      period = (capture - skew[lane]) >>> 2;
      slot   = int'((capture - skew[lane]) & 3);
      word   = sample_word(period, lane * NumSlots + slot);
      if (capture >= gap_start[lane] && capture < gap_end[lane]) begin
        adc_valid[lane] <= 1'b0;
        adc_data[lane]  <= '0;
        adc_ovr[lane]   <= 1'b0;
        adc_frame[lane] <= 1'b0;
      end else begin
        adc_valid[lane] <= 1'b1;
        adc_data[lane]  <= word[13:0];
        adc_ovr[lane]   <= word[14];
        adc_frame[lane] <= (slot == 0);
      end
    end
  end

endmodule
