// Admission of event reports into the shared buffer, with the per-channel accounting.
// Reports are registered and decided one cycle later, all lanes in one cycle in lane order.
// We keep RESIDENT, the free count, each channel's unmet reserve, the free-minus-unmet margin,
// random-drop excess and next drop key in flops, worked out a cycle ahead as if nothing were
// admitted or sent. Admissions and the event that completes on the stream are kept as one-bit
// corrections and folded in by the next cycle, so neither the decision nor tready feeds a
// carry chain.
module hdq_sched_admit
  import hdq_pkg::*;
#(
    parameter int unsigned ENTRIES = BUFFER_ENTRIES,
    parameter int unsigned CHANNELS = NUM_CHANNELS,
    localparam int unsigned ChannelWidth = $clog2(CHANNELS),
    localparam int unsigned CountWidth = $clog2(ENTRIES) + 1,
    localparam int unsigned ReserveWidth = $bits(SYS_CFG_RESET.min_reserve),
    localparam int unsigned ShareWidth = $bits(SYS_CFG_RESET.share),
    localparam int unsigned RampWidth = $bits(SYS_CFG_RESET.ramp),
    localparam int unsigned LfsrWidth = $bits(SYS_CFG_RESET.lfsr_seed)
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

    // An event packet is on the stream, including one whose last word is accepted in this cycle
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
  localparam int unsigned LevelWidth = KeyWidth - 8;
  localparam int unsigned VerdictWidth = LevelWidth + 1;
  localparam int unsigned SlotWidth = $clog2(ChannelsPerLane);
  localparam int unsigned MarginWidth = CountWidth + 2;
  localparam int unsigned SumRows = CHANNELS + 3;
  localparam int unsigned PrefixWidth = (VerdictWidth + 1 > MarginWidth) ? VerdictWidth + 1 :
      MarginWidth;
  localparam int unsigned MaxCsaLevels = 8;
  localparam int MarginFloor = -5;
  localparam int unsigned MarginLevels = 16;
  localparam int GapFloor = -6;
  localparam int unsigned GapLevels = 8;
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
  // excess >= ceil(((draw + 1) << RAMP) / 256), the drop threshold.
  function automatic logic [LevelWidth-1:0] drop_level(input logic [7:0] draw,
                                                       input logic [RampWidth-1:0] shift);
    logic [KeyWidth-1:0] key;
    key = KeyWidth'({1'b0, draw} + 9'd1) << shift;
    return LevelWidth'(key[KeyWidth-1:8]) + LevelWidth'(key[7:0] != '0);
  endfunction

  // Carry out of every bit of a + b, by a Kogge-Stone prefix tree. Synthesis builds a ripple
  // carry for a plain add or compare, which is too slow on the decision and margin paths.
  function automatic logic [PrefixWidth-1:0] carries(input logic [PrefixWidth-1:0] a,
                                                     input logic [PrefixWidth-1:0] b);
    logic [PrefixWidth-1:0] generate_bits;
    logic [PrefixWidth-1:0] propagate_bits;
    generate_bits  = a & b;
    propagate_bits = a ^ b;
    for (int level = 0; level < $clog2(PrefixWidth); level++) begin
      logic [PrefixWidth-1:0] group_generate;
      logic [PrefixWidth-1:0] group_propagate;
      int span;
      span = 1 << level;
      group_generate = generate_bits;
      group_propagate = propagate_bits;
      for (int bit_index = span; bit_index < PrefixWidth; bit_index++) begin
        group_generate[bit_index] = generate_bits[bit_index] ||
            (propagate_bits[bit_index] && generate_bits[bit_index-span]);
        group_propagate[bit_index] = propagate_bits[bit_index] &&
            propagate_bits[bit_index-span];
      end
      generate_bits  = group_generate;
      propagate_bits = group_propagate;
    end
    return generate_bits;
  endfunction

  function automatic logic [PrefixWidth-1:0] fast_add(input logic [PrefixWidth-1:0] a,
                                                      input logic [PrefixWidth-1:0] b);
    return a ^ b ^ (carries(a, b) << 1);
  endfunction

  function automatic logic [PrefixWidth-1:0] fast_add3(input logic [PrefixWidth-1:0] a,
                                                       input logic [PrefixWidth-1:0] b,
                                                       input logic [PrefixWidth-1:0] c);
    return fast_add(a ^ b ^ c, ((a & b) | (a & c) | (b & c)) << 1);
  endfunction

  // Whether a + b > bound in bits 0 to top, for signed values whose sum does not overflow
  // there: the sign of a + b + ~bound, from one rank of 3:2 compressors and the carry into the
  // top bit
  function automatic logic sum_above(input logic [PrefixWidth-1:0] a,
                                     input logic [PrefixWidth-1:0] b,
                                     input logic [PrefixWidth-1:0] bound, input int top);
    logic [PrefixWidth-1:0] third;
    logic [PrefixWidth-1:0] sum;
    logic [PrefixWidth-1:0] carry;
    third = ~bound;
    sum   = a ^ b ^ third;
    carry = ((a & b) | (a & third) | (b & third)) << 1;
    return !(sum[top] ^ carry[top] ^ carries(sum, carry)[top-1]);
  endfunction

  // Two rows with the sum of all rows, by 3:2 compressors a level at a time
  function automatic logic [1:0][MarginWidth-1:0] compress(
      input logic [MarginWidth-1:0] rows_in[SumRows]);
    logic [MarginWidth-1:0] rows[SumRows];
    logic [MarginWidth-1:0] reduced[SumRows];
    int count;
    rows  = rows_in;
    count = SumRows;
    for (int level = 0; level < MaxCsaLevels; level++) begin
      int groups;
      int next;
      groups  = (count > 2) ? count / 3 : 0;
      next    = 0;
      reduced = '{default: '0};
      for (int group = 0; group < SumRows / 3; group++) begin
        if (group < groups) begin
          logic [MarginWidth-1:0] a;
          logic [MarginWidth-1:0] b;
          logic [MarginWidth-1:0] c;
          a = rows[3*group];
          b = rows[3*group+1];
          c = rows[3*group+2];
          reduced[next] = a ^ b ^ c;
          reduced[next+1] = ((a & b) | (a & c) | (b & c)) << 1;
          next += 2;
        end
      end
      for (int row = 0; row < SumRows; row++) begin
        if (row >= 3 * groups && row < count) begin
          reduced[next] = rows[row];
          next++;
        end
      end
      rows  = reduced;
      count = next;
    end
    return {rows[1], rows[0]};
  endfunction

  // Registered reports
  logic        [      Lanes-1:0]                   in_valid;
  hdq_event_t  [      Lanes-1:0]                   in_event;
  logic        [      Lanes-1:0][ChannelWidth-1:0] in_channel;
  logic        [   CHANNELS-1:0]                   hit;

  // Per-channel state, each value with its pending one-bit corrections
  logic        [   CHANNELS-1:0][  CountWidth-1:0] resident_base;
  logic        [   CHANNELS-1:0]                   resident_add;
  logic        [   CHANNELS-1:0]                   resident_sub;
  logic        [   CHANNELS-1:0]                   unmet_zero;
  logic        [   CHANNELS-1:0]                   unmet_one;
  logic        [   CHANNELS-1:0]                   unmet_sub;
  logic signed [ExcessWidth-1:0]                   excess_base       [CHANNELS];
  logic        [   CHANNELS-1:0]                   excess_add;
  logic        [   CHANNELS-1:0]                   excess_sub;
  logic        [   CHANNELS-1:0][  CountWidth-1:0] pending;
  logic        [   CHANNELS-1:0][   LfsrWidth-1:0] lfsr;
  logic        [   CHANNELS-1:0][  LevelWidth-1:0] drop_threshold;
  logic        [  LfsrWidth-1:0]                   seed_seen;
  logic        [ CountWidth-1:0]                   free_base;
  logic                                            free_sent;
  logic        [            2:0]                   free_sub;
  logic        [MarginWidth-1:0]                   margin_sum;
  logic        [MarginWidth-1:0]                   margin_carry;
  logic                                            margin_sent;

  // Decision
  logic                                            accepting;
  logic        [      Lanes-1:0]                   unmet_lane;
  logic        [            2:0]                   unmet_admitted;
  logic        [   MarginLevels-1:0]               margin_over;
  logic        [            3:0]                   margin_shift;
  logic        [    2*Lanes-1:0]                   margin_shifted;
  logic        [      Lanes-1:0]                   margin_above;
  logic        [      Lanes-1:0]                   free_above;
  logic        [ CountWidth-1:0]                   free_now;
  logic        [      Lanes-1:0]                   under_reserve;
  logic        [      Lanes-1:0]                   random_drop;
  logic        [   CHANNELS-1:0]                   reserve_left;
  logic        [   CHANNELS-1:0]                   over_threshold;
  logic        [   CHANNELS-1:0]                   admitted;
  logic        [            2:0]                   admitted_total;

  // Next state, as if nothing were sent
  logic        [   CHANNELS-1:0]                   sent_hit;
  logic        [   CHANNELS-1:0]                   drop_hit;
  logic        [   CHANNELS-1:0][             1:0] drained;
  logic        [   CHANNELS-1:0][             1:0] lost;
  logic        [   CHANNELS-1:0][             1:0] lost_kept;
  logic        [   CHANNELS-1:0][  CountWidth-1:0] base;
  logic signed [ExcessWidth-1:0]                   gap               [CHANNELS];
  logic        [   CHANNELS-1:0][   GapLevels-1:0] gap_over;
  logic        [   CHANNELS-1:0][             2:0] excess_over;
  logic        [   CHANNELS-1:0]                   gap_open;
  logic        [   CHANNELS-1:0][ReserveWidth-1:0] next_unmet;
  logic        [   CHANNELS-1:0]                   sent_unmet;
  logic        [            5:0]                   drained_flush;
  logic        [            2:0]                   drained_report;
  logic        [ CountWidth-1:0]                   drained_total;
  logic        [ CountWidth-1:0]                   next_free;
  logic        [MarginWidth-1:0]                   next_margin_sum;
  logic        [MarginWidth-1:0]                   next_margin_carry;
  logic                                            reseed;
  logic                                            pending_any;

  // Input stage, with the channel decode registered to keep it off the next-state sums
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= '0;
      hit      <= '0;
    end else begin
      for (int lane = 0; lane < Lanes; lane++) begin
        in_valid[lane] <= report[lane].valid;
      end
      for (int channel = 0; channel < CHANNELS; channel++) begin
        int lane;
        lane = channel / ChannelsPerLane;
        hit[channel] <= report[lane].valid &&
            ChannelWidth'(report[lane].event_data.channel) == ChannelWidth'(channel);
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
      resident[channel] = resident_base[channel] + CountWidth'(resident_add[channel]) -
          CountWidth'(resident_sub[channel]);
    end
  end

  assign free_now = CountWidth'(fast_add3(
      PrefixWidth'(free_base), ~PrefixWidth'(free_sub), PrefixWidth'({free_sent, !free_sent})
  ));

  // Admissions under reserve, one a lane at most. Free entries less the unmet reserve of the
  // whole buffer was summed last cycle as two rows, and this count is one of its corrections.
  always_comb begin
    unmet_admitted = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      unmet_lane[lane] = |unmet_sub[lane*ChannelsPerLane+:ChannelsPerLane];
      unmet_admitted += 3'(unmet_lane[lane]);
    end
  end

  // Margin above each count of earlier admissions. The two rows are compared with every
  // threshold the correction can move them to, and the correction only picks a result, so no
  // add follows the popcount. The rows hold free less unmet, far from the ends of their range.
  always_comb begin
    for (int level = 0; level < MarginLevels; level++) begin
      margin_over[level] = sum_above(
          PrefixWidth'(margin_sum),
          PrefixWidth'(margin_carry),
          PrefixWidth'(MarginFloor + level),
          MarginWidth - 1
      );
    end

    // The registered admission count and the sent flag pick first, the unmet count last
    margin_shift = 4'(free_sub) + 4'(!margin_sent);
    for (int index = 0; index < 2 * Lanes; index++) begin
      margin_shifted[index] = margin_over[4'(index)+margin_shift];
    end
    for (int above = 0; above < Lanes; above++) begin
      margin_above[above] = 1'b0;
      for (int unmet = 0; unmet <= Lanes; unmet++) begin
        margin_above[above] |= unmet_admitted == 3'(unmet) &&
            margin_shifted[above-unmet+Lanes];
      end
      free_above[above] = 32'(free_now) > above;
    end
  end

  assign accepting = buffer_ready && !busy && !purge;

  // Both verdicts are worked out for every channel, and each lane picks among its own four.
  // A channel is under its reserve while the unmet reserve less the admission correction is
  // above zero.
  always_comb begin
    for (int channel = 0; channel < CHANNELS; channel++) begin
      reserve_left[channel] = !unmet_zero[channel] && !(unmet_sub[channel] && unmet_one[channel]);
      over_threshold[channel] = excess_over[channel][2'd1-2'(excess_add[channel])+
          2'(excess_sub[channel])];
    end
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [ChannelsPerLane-1:0] lane_reserve_left;
      logic [ChannelsPerLane-1:0] lane_over_threshold;
      logic [      SlotWidth-1:0] slot;
      lane_reserve_left = reserve_left[lane*ChannelsPerLane+:ChannelsPerLane];
      lane_over_threshold = over_threshold[lane*ChannelsPerLane+:ChannelsPerLane];
      slot = in_channel[lane][SlotWidth-1:0];
      under_reserve[lane] = lane_reserve_left[slot];
      random_drop[lane] = lane_over_threshold[slot];
    end
  end

  // Lane order: an earlier admission under reserve leaves free minus unmet as it was, any
  // other admission takes one from it. Each lane has a verdict ready for every pattern of
  // earlier admissions, and those admissions pick one, the latest lane last.
  always_comb begin
    logic [Lanes-1:0] chosen;
    chosen = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [2**(Lanes-1)-1:0] choice;
      choice = '0;
      for (int pattern = 0; pattern < (1 << lane); pattern++) begin
        int taken;
        int above_reserve;
        taken = 0;
        above_reserve = 0;
        for (int earlier = 0; earlier < lane; earlier++) begin
          if (pattern[earlier]) begin
            taken++;
            if (!under_reserve[earlier]) begin
              above_reserve++;
            end
          end
        end
        choice[pattern] = free_above[taken] &&
            (under_reserve[lane] || margin_above[above_reserve]);
      end
      for (int earlier = 0; earlier < lane; earlier++) begin
        for (int pattern = 0; pattern < (1 << (lane - earlier - 1)); pattern++) begin
          choice[pattern] = chosen[earlier] ? choice[2*pattern+1] : choice[2*pattern];
        end
      end
      chosen[lane] = in_valid[lane] && accepting && !random_drop[lane] && choice[0];
    end
    admit = chosen;
  end

  always_comb begin
    admitted_total = '0;
    for (int lane = 0; lane < Lanes; lane++) begin
      admitted_total += 3'(admit[lane]);
    end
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
    drained_flush  = '0;
    drained_report = '0;
    pending_any = 1'b0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      logic [2:0] removed;
      logic lane_admit;
      lane_admit = admit[channel/ChannelsPerLane];
      admitted[channel] = hit[channel] && lane_admit;
      sent_hit[channel] = sent_valid && sent_channel == ChannelWidth'(channel);
      drop_hit[channel] = drop_valid && drop_channel == ChannelWidth'(channel);

      // Up to three losses a cycle reach the counters, so a flush drains over many cycles
      drained[channel] = '0;
      if (busy) begin
        if (pending[channel] >= CountWidth'(3) - CountWidth'(hit[channel])) begin
          drained[channel] = 2'd3 - 2'(hit[channel]);
        end else begin
          drained[channel] = 2'(pending[channel]);
        end
      end
      // Losses other than a refusal are known before the decision
      lost_kept[channel] = 2'(drop_hit[channel]) + drained[channel];
      lost[channel] = (hit[channel] && !lane_admit) ? lost_kept[channel] + 2'd1 :
          lost_kept[channel];

      // Reserve gap as one three-input sum from the registers
      removed = 3'(drained[channel]) + 3'(drop_hit[channel]) + 3'(resident_sub[channel]) -
          3'(resident_add[channel]);
      base[channel] = resident[channel] - CountWidth'(drained[channel]) -
          CountWidth'(drop_hit[channel]);
      gap[channel] = ExcessWidth'(fast_add3(
          PrefixWidth'(min_reserve),
          ~PrefixWidth'(resident_base[channel]),
          PrefixWidth'(drained[channel]) + PrefixWidth'(drop_hit[channel]) +
              PrefixWidth'(resident_sub[channel]) + PrefixWidth'(!resident_add[channel])
      ));

      gap_open[channel] = gap_over[channel][3'(-GapFloor)-3'(removed)];
      next_unmet[channel] = gap_open[channel] ? ReserveWidth'(gap[channel]) : '0;

      // A sent event takes one more from a channel at or below its reserve
      sent_unmet[channel] = sent_hit[channel] && gap_over[channel][3'(-GapFloor-1)-3'(removed)];
      drained_flush += 6'(pending[channel] >= CountWidth'(3) ? CountWidth'(3) : pending[channel]);
      pending_any |= pending[channel] != '0;
    end

    // A channel with three or more pending drains one less beside a report. We sum the drains
    // from the registers alone and take the reports off apart, so the report flags reach only a
    // four-lane count. Every lane decodes exactly one channel, so it has at most one report.
    for (int lane = 0; lane < Lanes; lane++) begin
      logic lane_report;
      lane_report = 1'b0;
      for (int slot = 0; slot < ChannelsPerLane; slot++) begin
        int channel;
        channel = lane * ChannelsPerLane + slot;
        lane_report |= hit[channel] && pending[channel] >= CountWidth'(3);
      end
      drained_report += 3'(lane_report);
    end
    drained_total = CountWidth'(drop_valid) +
        (busy ? CountWidth'(drained_flush) - CountWidth'(drained_report) : '0);
    next_free = CountWidth'(fast_add(PrefixWidth'(free_now), PrefixWidth'(drained_total)));
  end

  // The sign of the gap comes from the reserve less the registered count, compared with each
  // small value that the removals can take, so it does not wait for the gap's carry
  for (genvar channel = 0; channel < CHANNELS; channel++) begin : g_gap
    always_comb begin
      for (int level = 0; level < GapLevels; level++) begin
        gap_over[channel][level] = sum_above(
            PrefixWidth'(min_reserve),
            ~PrefixWidth'(resident_base[channel]),
            PrefixWidth'(GapFloor + level - 1),
            PrefixWidth - 1
        );
      end

      // Excess over the drop threshold, less one, for each correction
      for (int level = 0; level < 3; level++) begin
        excess_over[channel][level] = sum_above(
            PrefixWidth'(excess_base[channel]),
            ~PrefixWidth'(drop_threshold[channel]),
            PrefixWidth'(level - 3),
            PrefixWidth - 1
        );
      end
    end
  end

  // Free entries less every unmet reserve, reduced by 3:2 compressors to two rows. The carry
  // propagate add is left to the decision cycle, where it runs beside the drop verdicts. The
  // drains enter as a row of their own, placed last so that it joins the tree a few levels
  // down, and never wait for the add that makes next_free.
  always_comb begin
    logic [MarginWidth-1:0] rows[SumRows];
    logic [1:0][MarginWidth-1:0] reduced;
    rows[0] = MarginWidth'(free_now);
    rows[1] = MarginWidth'(CHANNELS);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      rows[channel+2] = ~MarginWidth'(next_unmet[channel]);
    end
    rows[SumRows-1] = MarginWidth'(drained_total);
    reduced = compress(rows);
    next_margin_sum = reduced[0];
    next_margin_carry = reduced[1];
  end

  assign reseed = lfsr_seed != seed_seen;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_base    <= CountWidth'(ENTRIES);
      free_sent    <= 1'b0;
      free_sub     <= '0;
      margin_sum   <= MarginWidth'(ENTRIES) - MarginWidth'(CHANNELS * SYS_CFG_RESET.min_reserve);
      margin_carry <= '0;
      margin_sent  <= 1'b0;
      busy         <= 1'b0;
      seed_seen    <= SYS_CFG_RESET.lfsr_seed;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        resident_base[channel] <= '0;
        resident_add[channel] <= 1'b0;
        resident_sub[channel] <= 1'b0;
        unmet_zero[channel] <= SYS_CFG_RESET.min_reserve == '0;
        unmet_one[channel] <= SYS_CFG_RESET.min_reserve == ReserveWidth'(1);
        unmet_sub[channel] <= 1'b0;
        excess_base[channel] <= -ExcessWidth'(SYS_CFG_RESET.share);
        excess_add[channel] <= 1'b0;
        excess_sub[channel] <= 1'b0;
        pending[channel] <= '0;
        lfsr[channel] <= channel_seed(SYS_CFG_RESET.lfsr_seed, channel);
        drop_threshold[channel] <= drop_level(
            8'(lfsr_step(channel_seed(SYS_CFG_RESET.lfsr_seed, channel))), SYS_CFG_RESET.ramp
        );
      end
    end else begin
      free_base    <= next_free;
      free_sent    <= sent_valid;
      free_sub     <= admitted_total;
      margin_sum   <= next_margin_sum;
      margin_carry <= next_margin_carry;
      margin_sent  <= sent_valid && !sent_unmet[sent_channel];
      busy         <= purge || (busy && (!buffer_ready || pending_any));
      seed_seen    <= lfsr_seed;
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [LfsrWidth-1:0] run_lfsr;
        logic [LfsrWidth-1:0] seed_lfsr;

        // Next cycle's values, with this cycle's settings
        resident_base[channel] <= base[channel];
        resident_add[channel] <= admitted[channel];
        resident_sub[channel] <= sent_hit[channel];
        unmet_zero[channel] <= !gap_open[channel] && !sent_unmet[channel];
        unmet_one[channel] <= gap[channel] == ExcessWidth'(sent_unmet[channel] ? 0 : 1);
        unmet_sub[channel] <= admitted[channel] && (gap_open[channel] || sent_unmet[channel]);
        excess_base[channel] <= ExcessWidth'(base[channel]) - ExcessWidth'(share);
        excess_add[channel] <= admitted[channel];
        excess_sub[channel] <= sent_hit[channel];

        // Admission is closed in a purge, and the event on the stream completes
        if (purge) begin
          pending[channel] <= base[channel] -
              CountWidth'(stream_valid && stream_channel == ChannelWidth'(channel));
        end else begin
          pending[channel] <= pending[channel] - CountWidth'(drained[channel]);
        end

        // A reseed overrides the step of a report decided in the same cycle. It picks between
        // two finished thresholds, because the seed compare fans out to every channel and is
        // too late to enter the threshold add.
        run_lfsr  = hit[channel] ? lfsr_step(lfsr[channel]) : lfsr[channel];
        seed_lfsr = channel_seed(lfsr_seed, channel);
        lfsr[channel] <= reseed ? seed_lfsr : run_lfsr;
        drop_threshold[channel] <= reseed ? drop_level(8'(lfsr_step(seed_lfsr)), ramp) :
            drop_level(8'(lfsr_step(run_lfsr)), ramp);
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
        count_inc[channel].sent <= sent_hit[channel];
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
  // Reference unmet reserve and margin, summed the long way
  logic [CHANNELS-1:0][ReserveWidth-1:0] unmet_reference;
  logic signed [MarginWidth-1:0] margin_reference;

  // The margin that the decision's compares stand for, from the two rows and the corrections
  logic signed [            4:0] margin_correction;
  logic signed [MarginWidth-1:0] margin;

  assign margin_correction = 5'(unmet_admitted) + 5'(margin_sent) - 5'(free_sub);
  assign margin = margin_sum + margin_carry + MarginWidth'(margin_correction);

  logic [31:0] resident_total;
  logic flags_match;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        unmet_reference[channel] <= SYS_CFG_RESET.min_reserve;
      end
    end else begin
      for (int channel = 0; channel < CHANNELS; channel++) begin
        logic [CountWidth-1:0] remaining;
        remaining = base[channel] - CountWidth'(sent_hit[channel]);
        if (ExcessWidth'(min_reserve) > ExcessWidth'(remaining)) begin
          unmet_reference[channel] <= min_reserve - ReserveWidth'(remaining);
        end else begin
          unmet_reference[channel] <= '0;
        end
      end
    end
  end

  always_comb begin
    margin_reference = MarginWidth'(free_now);
    resident_total   = '0;
    flags_match      = 1'b1;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      flags_match &= unmet_zero[channel] == (unmet_reference[channel] == '0) &&
          unmet_one[channel] == (unmet_reference[channel] == ReserveWidth'(1));
      margin_reference -= MarginWidth'(unmet_reference[channel]) - MarginWidth'(unmet_sub[channel]);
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
  a_one_report_per_lane :
  assert property (@(posedge clk) disable iff (!rst_n)
      $onehot0(hit[3:0]) && $onehot0(hit[7:4]) && $onehot0(hit[11:8]) && $onehot0(hit[15:12]))
  else $error("hdq_sched_admit: two reports on one lane");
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
  assert property (@(posedge clk) disable iff (!rst_n) sent_valid |-> base[sent_channel] != '0)
  else $error("hdq_sched_admit: event sent that was not resident");
  a_sent_on_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      sent_valid |-> stream_valid && stream_channel == sent_channel)
  else $error("hdq_sched_admit: event sent that was not on the stream");
  a_unmet_flags :
  assert property (@(posedge clk) disable iff (!rst_n) flags_match)
  else $error("hdq_sched_admit: unmet flags differ from the reference");
  a_margin_matches :
  assert property (@(posedge clk) disable iff (!rst_n) margin == margin_reference)
  else $error("hdq_sched_admit: margin %0d, free less unmet reserve %0d", margin, margin_reference);
  a_no_overfill :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_now) <= ENTRIES)
  else $error("hdq_sched_admit: buffer overfilled");
`endif

endmodule
