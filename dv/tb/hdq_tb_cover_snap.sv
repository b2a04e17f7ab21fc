// Cover points of the snapshot unit, bound into hdq_snap
module hdq_tb_cover_snap
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Arming and decisions
    input logic         fill_now,
    input snap_mode_e   armed_mode,
    input logic         accept,
    input snap_source_e accept_source,
    input logic         accept_odd,
    input logic         prescaled,
    input logic         missed,
    input logic         freeze_now,

    // Readout
    input logic              readout_start,
    input snap_tap_e         tap,
    input logic              same_slot_pair,
    input logic              cut,
    input logic              on_stream,
    input logic              readout_single,
    input logic              readout_double,
    input logic              fifo_full,
    input logic              wave_ready,
    input logic              status_push,
    input logic        [6:2] status_flags
);

  // Arming in each mode
  c_snap_arm_off :
  cover property (@(posedge clk) disable iff (!rst_n) fill_now && armed_mode == SNAP_OFF);

  c_snap_arm_single :
  cover property (@(posedge clk) disable iff (!rst_n) fill_now && armed_mode == SNAP_SINGLE);

  c_snap_arm_continuous :
  cover property (@(posedge clk) disable iff (!rst_n) fill_now && armed_mode == SNAP_CONTINUOUS);

  // Candidates
  c_snap_accept_open :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_source == SOURCE_OPEN);

  c_snap_accept_force :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_source == SOURCE_FORCE);

  c_snap_accept_burst :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_source == SOURCE_BURST);

  c_snap_odd_start :
  cover property (@(posedge clk) disable iff (!rst_n) accept && accept_odd);

  c_snap_prescaled :
  cover property (@(posedge clk) disable iff (!rst_n) prescaled);

  c_snap_missed :
  cover property (@(posedge clk) disable iff (!rst_n) missed);

  // A short record whose last sample is in the ring at its decision freezes right after it
  logic [3:0] since_accept;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_accept <= '1;
    end else if (accept) begin
      since_accept <= '0;
    end else if (since_accept != '1) begin
      since_accept <= since_accept + 1'b1;
    end
  end

  c_snap_freeze_at_decision :
  cover property (@(posedge clk) disable iff (!rst_n) freeze_now && since_accept < 4'd3);

  // Records of each tap
  c_snap_record_raw :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && tap == TAP_RAW);

  c_snap_record_baseline_sub :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && tap == TAP_BASELINE_SUB);

  c_snap_record_fast :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && tap == TAP_FAST);

  c_snap_record_shaped :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && tap == TAP_SHAPED);

  c_snap_record_same_slot :
  cover property (@(posedge clk) disable iff (!rst_n) readout_start && same_slot_pair);

  // ABORT or ARM during a readout, with a packet on the stream and before one starts
  c_snap_cut_on_stream :
  cover property (@(posedge clk) disable iff (!rst_n) cut && on_stream);

  c_snap_cut_before_packet :
  cover property (@(posedge clk) disable iff (!rst_n) cut && !on_stream);

  // Ring errors and the prefetch FIFO under backpressure
  c_snap_readout_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) readout_single);

  c_snap_readout_uncorrectable :
  cover property (@(posedge clk) disable iff (!rst_n) readout_double);

  c_snap_fifo_full_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) fifo_full && !wave_ready);

  // Record flags in a status word
  c_snap_status_invalid :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[2]);

  c_snap_status_test_pattern :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[3]);

  c_snap_status_realign :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[4]);

  c_snap_status_settings :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[5]);

  c_snap_status_time_set :
  cover property (@(posedge clk) disable iff (!rst_n) status_push && status_flags[6]);

endmodule

// A gate-level netlist keeps no RTL hierarchy to bind into
`ifndef HDQ_GATE_LEVEL
bind hdq_snap hdq_tb_cover_snap u_cover_snap (
    .clk(clk),
    .rst_n(rst_n),
    .fill_now(u_record.fill_now),
    .armed_mode(u_record.mode),
    .accept(u_record.accept),
    .accept_source(u_record.accept_source),
    .accept_odd(u_record.u_decide.accept_odd),
    .prescaled((u_record.u_decide.step_valid & ~u_record.u_decide.step_kept) != '0),
    .missed(u_record.snap_status.missed != '0),
    .freeze_now(u_record.freeze_now),
    .readout_start(u_record.readout_start),
    .tap(u_record.tap),
    .same_slot_pair(u_record.capture_enable[0] && u_record.capture_enable[1] &&
                    u_record.capture_channel[0][1:0] == u_record.capture_channel[1][1:0] &&
                    u_record.capture_channel[0][3:2] != u_record.capture_channel[1][3:2]),
    .cut(u_readout.cut_now),
    .on_stream(u_readout.on_stream),
    .readout_single(u_readout.error_single),
    .readout_double(u_readout.error_double),
    .fifo_full(32'(u_readout.fifo_count) == u_readout.FifoDepth),
    .wave_ready(wave_ready),
    .status_push(u_readout.push && u_readout.decode_item.last),
    .status_flags(u_readout.assembled[6:2])
);
`endif
