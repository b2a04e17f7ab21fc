// Cover points of the energy spectra, bound into hdq_spectra.
// The lane and readout signals come in through the bind, so a lane's points stay apart.
module hdq_tb_cover_spectra
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Boundaries and bank states
    input logic                                    close_now,
    input logic                                    open_now,
    input logic                                    defer_now,
    input logic                                    arm_now,
    input logic                                    acc_bank,
    input logic [  SPEC_BANKS-1:0]                 bank_clearing,
    input logic [  SPEC_BANKS-1:0]                 bank_draining,
    input logic [  SPEC_BANKS-1:0]                 bank_reading,
    input logic [  SPEC_BANKS-1:0]                 pending,
    input logic [   NUM_LANES-1:0][SPEC_BANKS-1:0] lane_pending,
    input logic [NUM_CHANNELS-1:0]                 close_mask,
    input logic                                    readout_start,
    input logic                                    readout_bank,

    // Accumulation
    input logic [NUM_LANES-1:0]                        binned_valid,
    input logic [NUM_LANES-1:0][$clog2(SPEC_BINS)-1:0] binned_bin,
    input logic [NUM_LANES-1:0]                        increment_single,
    input logic [NUM_LANES-1:0]                        increment_double,
    input logic [NUM_LANES-1:0]                        increment_saturated,

    // Readout
    input logic       readout_single,
    input logic       readout_double,
    input logic       fifo_full,
    input logic       spec_ready,
    input logic       status_push,
    input logic [2:0] status_flags,
    input logic       status_packet_double
);

  localparam int unsigned BinWidth = $clog2(SPEC_BINS);
  localparam logic [BinWidth-1:0] BinUnderflow = BinWidth'(0);
  localparam logic [BinWidth-1:0] BinOverflow = BinWidth'(SPEC_BINS - 3);
  localparam logic [BinWidth-1:0] BinUltrawide = BinWidth'(SPEC_BINS - 2);
  localparam logic [BinWidth-1:0] BinSaturated = BinWidth'(SPEC_BINS - 1);
  localparam int unsigned StatusSettings = 0;
  localparam int unsigned StatusUncorrectable = 1;
  localparam int unsigned StatusExtended = 2;

  typedef enum logic [2:0] {
    BinClassUnderflow,
    BinClassNormal,
    BinClassOverflow,
    BinClassUltrawide,
    BinClassSaturated
  } bin_class_e;

  function automatic bin_class_e class_of(input logic [BinWidth-1:0] bin);
    case (bin)
      BinUnderflow: return BinClassUnderflow;
      BinOverflow: return BinClassOverflow;
      BinUltrawide: return BinClassUltrawide;
      BinSaturated: return BinClassSaturated;
      default: return BinClassNormal;
    endcase
  endfunction

  // The cycle after a swap, with the bank it closed
  logic closed;
  logic closed_bank;

  // An enable that found a bank in readout, and that bank
  logic armed_in_readout;
  logic armed_read_bank;

  // Tagged work seen in each bank's drain
  logic [SPEC_BANKS-1:0] drain_work;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      closed           <= 1'b0;
      closed_bank      <= 1'b0;
      armed_in_readout <= 1'b0;
      armed_read_bank  <= 1'b0;
      drain_work       <= '0;
    end else begin
      closed           <= close_now;
      closed_bank      <= acc_bank;
      armed_in_readout <= arm_now && bank_reading != '0;
      armed_read_bank  <= bank_reading[1];
      for (int bank = 0; bank < SPEC_BANKS; bank++) begin
        if (close_now && acc_bank == 1'(bank)) begin
          drain_work[bank] <= 1'b0;
        end else if (bank_draining[bank] && pending[bank]) begin
          drain_work[bank] <= 1'b1;
        end
      end
    end
  end

  // Swaps
  c_spec_swap_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) defer_now);

  c_spec_swap_close_and_open :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && open_now);

  c_spec_swap_final :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && !open_now);

  c_spec_close_empty_mask :
  cover property (@(posedge clk) disable iff (!rst_n) close_now && close_mask == '0);

  // The enable must clear the other bank and leave the readout running
  c_spec_enable_during_readout :
  cover property (@(posedge clk) disable iff (!rst_n)
      armed_in_readout && bank_reading[armed_read_bank] && bank_clearing[!armed_read_bank]);

  // Reports tagged for the closing bank, still in the lane after the swap
  c_spec_held_across_swap_lane0 :
  cover property (@(posedge clk) disable iff (!rst_n) closed && lane_pending[0][closed_bank]);

  c_spec_held_across_swap_lane1 :
  cover property (@(posedge clk) disable iff (!rst_n) closed && lane_pending[1][closed_bank]);

  c_spec_held_across_swap_lane2 :
  cover property (@(posedge clk) disable iff (!rst_n) closed && lane_pending[2][closed_bank]);

  c_spec_held_across_swap_lane3 :
  cover property (@(posedge clk) disable iff (!rst_n) closed && lane_pending[3][closed_bank]);

  c_spec_readout_after_drain_work :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && drain_work[readout_bank]);

  // Context flags in the status word
  c_spec_status_settings :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[StatusSettings]);

  c_spec_status_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n)
      status_push && status_flags[StatusUncorrectable]);

  c_spec_status_uncorrectable_in_readout :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_packet_double);

  c_spec_status_extended :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[StatusExtended]);

  // Bank errors
  c_spec_accumulate_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) increment_single != '0);

  c_spec_accumulate_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) increment_double != '0);

  c_spec_readout_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) readout_single);

  c_spec_readout_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) readout_double);

  c_spec_bin_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) increment_saturated != '0);

  c_spec_fifo_full_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && !spec_ready);

  // Bin classes
  covergroup cg_spec_bin with function sample (bin_class_e bin_class);
    cp_bin: coverpoint bin_class {
      bins underflow = {BinClassUnderflow};
      bins normal = {BinClassNormal};
      bins overflow = {BinClassOverflow};
      bins ultrawide = {BinClassUltrawide};
      bins saturated = {BinClassSaturated};
    }
  endgroup

  cg_spec_bin spec_bin = new();

  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (binned_valid[lane]) spec_bin.sample(class_of(binned_bin[lane]));
      end
    end
  end

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into. The lane terms are listed
// lane by lane, four lanes as in hdq_top.
`ifndef HDQ_GATE_LEVEL
bind hdq_spectra hdq_tb_cover_spectra u_cover_spectra (
    .clk(clk),
    .rst_n(rst_n),
    .close_now(close_now),
    .open_now(open_now),
    .defer_now(defer_now),
    .arm_now(arm_now),
    .acc_bank(acc_bank),
    .bank_clearing({bank_state[1] == BANK_CLEAR, bank_state[0] == BANK_CLEAR}),
    .bank_draining({bank_state[1] == BANK_DRAIN, bank_state[0] == BANK_DRAIN}),
    .bank_reading({bank_state[1] == BANK_READ, bank_state[0] == BANK_READ}),
    .pending(pending),
    .lane_pending(lane_pending),
    .close_mask(ctx_mask[acc_bank]),
    .readout_start(readout_start),
    .readout_bank(readout_bank),
    .binned_valid({
      g_lane[3].u_lane.binned_valid,
      g_lane[2].u_lane.binned_valid,
      g_lane[1].u_lane.binned_valid,
      g_lane[0].u_lane.binned_valid
    }),
    .binned_bin({
      g_lane[3].u_lane.binned_bin,
      g_lane[2].u_lane.binned_bin,
      g_lane[1].u_lane.binned_bin,
      g_lane[0].u_lane.binned_bin
    }),
    .increment_single(increment_single),
    .increment_double(increment_double),
    .increment_saturated({
      g_lane[3].u_lane.decode_stage.valid && !g_lane[3].u_lane.decode_double
          && g_lane[3].u_lane.decode_count == '1,
      g_lane[2].u_lane.decode_stage.valid && !g_lane[2].u_lane.decode_double
          && g_lane[2].u_lane.decode_count == '1,
      g_lane[1].u_lane.decode_stage.valid && !g_lane[1].u_lane.decode_double
          && g_lane[1].u_lane.decode_count == '1,
      g_lane[0].u_lane.decode_stage.valid && !g_lane[0].u_lane.decode_double
          && g_lane[0].u_lane.decode_count == '1
    }),
    .readout_single(readout_single),
    .readout_double(readout_double),
    .fifo_full(32'(u_readout.fifo_count) == u_readout.FifoDepth),
    .spec_ready(spec_ready),
    .status_push(u_readout.decode_stage.valid && u_readout.decode_stage.last),
    .status_flags(u_readout.assembled[2:0]),
    .status_packet_double(u_readout.packet_double)
);
`endif
