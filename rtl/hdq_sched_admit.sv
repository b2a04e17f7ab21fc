// Admission of event reports into the shared buffer, with the per-channel accounting.
// Reports are registered and decided one cycle later, all lanes in one cycle in lane order.
// We keep RESIDENT, the free count, each channel's unmet reserve, random-drop excess and next
// drop key in flops, worked out a cycle ahead as if nothing were admitted. The admissions
// themselves are kept as one-bit corrections and folded in by the next cycle's arithmetic,
// so a decision never feeds a carry chain.
module hdq_sched_admit
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES = BUFFER_ENTRIES,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    localparam int unsigned ChannelWidth = $clog2(CHANNELS),
    localparam int unsigned CountWidth = $clog2(ENTRIES) + 1,
    localparam int unsigned ReserveWidth = 9,
    localparam int unsigned ShareWidth = 12,
    localparam int unsigned RampWidth = 4,
    localparam int unsigned LfsrWidth = 16
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic [ReserveWidth-1:0] min_reserve,
    input logic [  ShareWidth-1:0] share,
    input logic [   RampWidth-1:0] ramp,
    input logic [   LfsrWidth-1:0] lfsr_seed,

    input hdq_report_t [NUM_LANES-1:0] report,
    input logic                        buffer_ready,

    // A flush or a list reset empties the buffer in this cycle
    input logic                    purge,
    input logic                    sent_valid,
    input logic [ChannelWidth-1:0] sent_channel,
    input logic                    drop_valid,
    input logic [ChannelWidth-1:0] drop_channel,
    input logic                    stream_valid,
    input logic [ChannelWidth-1:0] stream_channel,

    output logic           [NUM_LANES-1:0]                 admit,
    output hdq_event_t     [NUM_LANES-1:0]                 admit_event,
    output hdq_count_inc_t [ CHANNELS-1:0]                 count_inc,
    output logic                                           busy,
    output logic                                           empty,
    output logic           [ CHANNELS-1:0][CountWidth-1:0] resident
);

  localparam int unsigned Lanes = NUM_LANES;
  localparam int unsigned ChannelsPerLane = CHANNELS / Lanes;
  localparam int unsigned ExcessWidth = CountWidth + 1;
  localparam int unsigned KeyWidth = 9 + 16;
  localparam int unsigned MarginWidth = CountWidth + 2;
  localparam logic [LfsrWidth-1:0] LfsrTaps = 16'hB400;
  localparam logic [LfsrWidth-1:0] SeedStride = 16'h1111;

  // Next state of the Galois LFSR
  function automatic logic [LfsrWidth-1:0] lfsr_step(input logic [LfsrWidth-1:0] state);
    return (state >> 1) ^ (state[0] ? LfsrTaps : '0);
  endfunction

  function automatic logic [LfsrWidth-1:0] channel_seed(input logic [LfsrWidth-1:0] seed,
                                                        input int unsigned channel);
    logic [LfsrWidth-1:0] value;
    value = seed ^ LfsrWidth'(SeedStride * channel);
    return (value == '0) ? LfsrWidth'(1) : value;
  endfunction

  // A report is dropped when draw < min(256, (excess << 8) >> RAMP). We test the equivalent
  // (draw + 1) << RAMP <= excess << 8, which needs no shift to the right.
  function automatic logic [KeyWidth-1:0] drop_key(input logic [7:0] draw,
                                                   input logic [RampWidth-1:0] shift);
    return KeyWidth'({1'b0, draw} + 9'd1) << shift;
  endfunction

  // Registered reports
  logic        [      Lanes-1:0]                   in_valid;
  hdq_event_t  [      Lanes-1:0]                   in_event;
  logic        [      Lanes-1:0][ChannelWidth-1:0] in_channel;

  // Per-channel state, each value with its pending one-bit correction
  logic        [   CHANNELS-1:0][  CountWidth-1:0] resident_base;
  logic        [   CHANNELS-1:0]                   resident_add;
  logic        [   CHANNELS-1:0][ReserveWidth-1:0] unmet_base;
  logic        [   CHANNELS-1:0]                   unmet_sub;
  logic signed [ExcessWidth-1:0]                   excess_base    [CHANNELS];
  logic        [   CHANNELS-1:0]                   excess_add;
  logic        [   CHANNELS-1:0][  CountWidth-1:0] pending;
  logic        [   CHANNELS-1:0][   LfsrWidth-1:0] lfsr;
  logic        [   CHANNELS-1:0][    KeyWidth-1:0] key;
  logic        [  LfsrWidth-1:0]                   seed_seen;
  logic        [ CountWidth-1:0]                   free_base;
  logic        [            2:0]                   free_sub;

  // Decision
  logic                                            accepting;
  logic signed [MarginWidth-1:0]                   margin;
  logic        [ CountWidth-1:0]                   free_now;
  logic        [      Lanes-1:0]                   under_reserve;
  logic        [      Lanes-1:0]                   random_drop;
  logic        [   CHANNELS-1:0]                   hit;
  logic        [   CHANNELS-1:0]                   admitted;
  logic        [   CHANNELS-1:0][             1:0] drained;
  logic        [   CHANNELS-1:0][             1:0] lost;
  logic        [   CHANNELS-1:0][  CountWidth-1:0] base;
  logic        [   CHANNELS-1:0][ReserveWidth-1:0] next_unmet;
  logic        [ CountWidth-1:0]                   next_free;
  logic        [            2:0]                   admitted_total;
  logic                                            reseed;
  logic                                            pending_any;

  // Input stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        in_valid[lane] <= report[lane].valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < Lanes; lane++) begin
      if (report[lane].valid) begin
        in_event[lane] <= report[lane].event_data;
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      in_channel[lane] = ChannelWidth'(in_event[lane].channel);
    end
  end

  // Current values
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      resident[channel] = resident_base[channel] + CountWidth'(resident_add[channel]);
    end
  end

  assign free_now = free_base - CountWidth'(free_sub);

  // Free entries less the unmet reserve of the whole buffer
  always_comb begin
    logic [MarginWidth-1:0] total;
    total = MarginWidth'(free_base) - MarginWidth'(free_sub);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      total = total - MarginWidth'(unmet_base[channel]) + MarginWidth'(unmet_sub[channel]);
    end
    margin = total;
  end

  assign accepting = buffer_ready && !busy && !purge;

  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic signed [ExcessWidth-1:0] excess;
      logic [ReserveWidth-1:0] unmet;
      unmet = unmet_base[in_channel[lane]];
      excess = excess_base[in_channel[lane]] + ExcessWidth'(excess_add[in_channel[lane]]);
      under_reserve[lane] = unmet > ReserveWidth'(unmet_sub[in_channel[lane]]);
      random_drop[lane] = excess > 0 && key[in_channel[lane]] <= KeyWidth'(unsigned'(excess)) << 8;
    end
  end

  // Lane order: an earlier admission under reserve leaves free minus unmet as it was, any
  // other admission takes one from it
  always_comb begin
    int unsigned taken;
    int unsigned above_reserve;
    taken = 0;
    above_reserve = 0;
    for (int lane = 0; lane < Lanes; lane++) begin
      admit[lane] = in_valid[lane] && accepting && !random_drop[lane] &&
          32'(free_now) > taken && (under_reserve[lane] ||
          margin > $signed(MarginWidth'(above_reserve)));
      if (admit[lane]) begin
        taken++;
        if (!under_reserve[lane]) begin
          above_reserve++;
        end
      end
    end
    admitted_total = 3'(taken);
  end

  // Buffer image with type and instance ID left for the serializer
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      admit_event[lane]             = in_event[lane];
      admit_event[lane].is_event    = 1'b0;
      admit_event[lane].instance_id = '0;
    end
  end

  // Per-channel moves other than admission
  always_comb begin
    next_free   = free_now + CountWidth'(sent_valid) + CountWidth'(drop_valid);
    pending_any = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      int   lane;
      logic admission_loss;
      lane = channel / ChannelsPerLane;
      hit[channel] = in_valid[lane] && in_channel[lane] == ChannelWidth'(channel);
      admitted[channel] = hit[channel] && admit[lane];
      admission_loss = hit[channel] && !admit[lane];

      // Up to three losses a cycle reach the counters, so a flush drains over many cycles
      drained[channel] = '0;
      if (busy) begin
        if (pending[channel] >= CountWidth'(3) - CountWidth'(hit[channel])) begin
          drained[channel] = 2'd3 - 2'(hit[channel]);
        end else begin
          drained[channel] = 2'(pending[channel]);
        end
      end
      lost[channel] = 2'(admission_loss) + 2'(drop_valid && drop_channel == ChannelWidth'(channel)) +
          drained[channel];

      base[channel] = resident[channel] - CountWidth'(drained[channel]) -
          CountWidth'(sent_valid && sent_channel == ChannelWidth'(channel)) -
          CountWidth'(drop_valid && drop_channel == ChannelWidth'(channel));
      if (ExcessWidth'(min_reserve) > ExcessWidth'(base[channel])) begin
        next_unmet[channel] = min_reserve - ReserveWidth'(base[channel]);
      end else begin
        next_unmet[channel] = '0;
      end
      next_free += CountWidth'(drained[channel]);
      pending_any |= pending[channel] != '0;
    end
  end

  assign reseed = lfsr_seed != seed_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_base <= CountWidth'(ENTRIES);
      free_sub  <= '0;
      busy      <= 1'b0;
      seed_seen <= SYS_CFG_RESET.lfsr_seed;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        resident_base[channel] <= '0;
        resident_add[channel] <= 1'b0;
        unmet_base[channel] <= SYS_CFG_RESET.min_reserve;
        unmet_sub[channel] <= 1'b0;
        excess_base[channel] <= -ExcessWidth'(SYS_CFG_RESET.share);
        excess_add[channel] <= 1'b0;
        pending[channel] <= '0;
        lfsr[channel] <= channel_seed(SYS_CFG_RESET.lfsr_seed, channel);
        key[channel] <= drop_key(
            8'(lfsr_step(channel_seed(SYS_CFG_RESET.lfsr_seed, channel))), SYS_CFG_RESET.ramp
        );
      end
    end else begin
      free_base <= next_free;
      free_sub  <= admitted_total;
      busy      <= purge || (busy && (!buffer_ready || pending_any));
      seed_seen <= lfsr_seed;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [LfsrWidth-1:0] next_lfsr;

        // Next cycle's values, with this cycle's settings
        resident_base[channel] <= base[channel];
        resident_add[channel]  <= admitted[channel];
        unmet_base[channel]    <= next_unmet[channel];
        unmet_sub[channel]     <= admitted[channel] && next_unmet[channel] != '0;
        excess_base[channel]   <= ExcessWidth'(base[channel]) - ExcessWidth'(share);
        excess_add[channel]    <= admitted[channel];

        // Admission is closed in a purge, and the event on the stream completes
        if (purge) begin
          pending[channel] <= base[channel] -
              CountWidth'(stream_valid && stream_channel == ChannelWidth'(channel));
        end else begin
          pending[channel] <= pending[channel] - CountWidth'(drained[channel]);
        end

        // A reseed overrides the step of a report decided in the same cycle
        if (reseed) begin
          next_lfsr = channel_seed(lfsr_seed, channel);
        end else if (hit[channel]) begin
          next_lfsr = lfsr_step(lfsr[channel]);
        end else begin
          next_lfsr = lfsr[channel];
        end
        lfsr[channel] <= next_lfsr;
        key[channel]  <= drop_key(8'(lfsr_step(next_lfsr)), ramp);
      end
    end
  end

  // Counter increments, one cycle after the move
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_inc <= '0;
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int lane;
        lane = channel / ChannelsPerLane;
        count_inc[channel].flux <= hit[channel];
        count_inc[channel].lost <= lost[channel];
        count_inc[channel].sent <= sent_valid && sent_channel == ChannelWidth'(channel);
        count_inc[channel].normal <= hit[channel] && in_event[lane].event_class == CLASS_NORMAL;
        count_inc[channel].ultrawide <= hit[channel] &&
            in_event[lane].event_class == CLASS_ULTRAWIDE;
        count_inc[channel].saturated <= hit[channel] &&
            in_event[lane].event_class == CLASS_SATURATED;
        count_inc[channel].pileup <= hit[channel] && in_event[lane].flags.piled_up;
      end
    end
  end

  assign empty = free_now == CountWidth'(ENTRIES) && in_valid == '0;

`ifndef SYNTHESIS
  logic [31:0] resident_total;
  always_comb begin
    resident_total = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      resident_total += 32'(resident[channel]);
    end
  end

  a_lane_channels :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid != '0 |-> (in_valid[0] -> 32'(in_channel[0]) / ChannelsPerLane == 0) &&
      (in_valid[1] -> 32'(in_channel[1]) / ChannelsPerLane == 1) &&
      (in_valid[2] -> 32'(in_channel[2]) / ChannelsPerLane == 2) &&
      (in_valid[3] -> 32'(in_channel[3]) / ChannelsPerLane == 3))
  else $error("hdq_sched_admit: a report on the lane of another channel");
  a_free_matches :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_now) + resident_total == ENTRIES)
  else $error("hdq_sched_admit: free count differs from the residents");
  a_no_admission_in_purge :
  assert property (@(posedge clk) disable iff (!rst_n) purge |-> admit == '0)
  else $error("hdq_sched_admit: admission during a purge");
  a_pending_within :
  assert property (@(posedge clk) disable iff (!rst_n) !busy |-> pending == '0)
  else $error("hdq_sched_admit: losses left over after a flush");
  a_no_loss_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> resident[sent_channel] != '0)
  else $error("hdq_sched_admit: event sent that was not resident");
  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_now) <= ENTRIES)
  else $error("hdq_sched_admit: buffer overfilled");
`endif

endmodule
