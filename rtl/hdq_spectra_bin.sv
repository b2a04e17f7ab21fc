// Spectrum bin of one report, in two stages: offset, then shift and range
module hdq_spectra_bin
  import hdq_pkg::*;
#(
    parameter  int unsigned SLOTS     = NUM_SLOTS,
    parameter  int unsigned BINS      = SPEC_BINS,
    localparam int unsigned SlotWidth = $clog2(SLOTS),
    localparam int unsigned BinWidth  = $clog2(BINS)
) (
    input logic clk,
    input logic rst_n,

    input logic                                 in_valid,
    input logic              [   SlotWidth-1:0] in_slot,
    input logic                                 in_bank,
    input event_class_e                         in_class,
    input logic              [ENERGY_WIDTH-1:0] in_energy,
    input hdq_spec_bin_cfg_t                    in_map,

    output logic                 out_valid,
    output logic [SlotWidth-1:0] out_slot,
    output logic                 out_bank,
    output logic [ BinWidth-1:0] out_bin
);

  localparam int unsigned NormalBins = BINS - 4;
  localparam logic [BinWidth-1:0] BinUnderflow = BinWidth'(0);
  localparam logic [BinWidth-1:0] BinOverflow = BinWidth'(BINS - 3);
  localparam logic [BinWidth-1:0] BinUltrawide = BinWidth'(BINS - 2);
  localparam logic [BinWidth-1:0] BinSaturated = BinWidth'(BINS - 1);

  // Offset
  logic [ENERGY_WIDTH:0] difference;

  assign difference = {1'b0, in_energy} - {1'b0, in_map.offset};

  logic                                offset_valid;
  logic         [       SlotWidth-1:0] offset_slot;
  logic                                offset_bank;
  event_class_e                        offset_class;
  logic                                offset_under;
  logic         [    ENERGY_WIDTH-1:0] offset_energy;
  logic         [SPEC_SHIFT_WIDTH-1:0] offset_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offset_valid  <= 1'b0;
      offset_slot   <= '0;
      offset_bank   <= 1'b0;
      offset_class  <= CLASS_NORMAL;
      offset_under  <= 1'b0;
      offset_energy <= '0;
      offset_shift  <= '0;
    end else begin
      offset_valid  <= in_valid;
      offset_slot   <= in_slot;
      offset_bank   <= in_bank;
      offset_class  <= in_class;
      offset_under  <= difference[ENERGY_WIDTH];
      offset_energy <= difference[ENERGY_WIDTH-1:0];
      offset_shift  <= in_map.shift;
    end
  end

  // Shift and range
  logic [ENERGY_WIDTH-1:0] scaled;
  logic                    over;

  assign scaled = offset_energy >> offset_shift;

  if (NormalBins > 0) begin : g_normal_bins
    assign over = 32'(scaled) >= NormalBins;
  end else begin : g_no_normal_bins
    assign over = 1'b1;
  end

  always_comb begin
    unique case (offset_class)
      CLASS_ULTRAWIDE: out_bin = BinUltrawide;
      CLASS_SATURATED: out_bin = BinSaturated;
      default: begin
        if (offset_under) begin
          out_bin = BinUnderflow;
        end else if (over) begin
          out_bin = BinOverflow;
        end else begin
          out_bin = BinWidth'(scaled) + 1'b1;
        end
      end
    endcase
  end

  assign out_valid = offset_valid;
  assign out_slot  = offset_slot;
  assign out_bank  = offset_bank;

`ifndef SYNTHESIS
  // Assertions
  a_class_known :
  assert property (@(posedge clk) disable iff (!rst_n) offset_valid |-> offset_class != CLASS_RESERVED)
  else $error("hdq_spectra_bin: report of the reserved class");

`endif

  if (BINS < 4 || (1 << BinWidth) != BINS) begin : g_bins_check
    $error("hdq_spectra_bin: BINS must be a power of two of at least 4, not %0d", BINS);
  end

endmodule
