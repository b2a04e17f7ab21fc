// Candidates of the snapshot unit and their decisions. Every candidate of decision period D is
// known when D starts, so we load them at its tap_start and work through them in the four cycles
// after it: FORCE and the bursts first, then the opens of one lane a cycle, which keeps them in
// channel order. Prescale and the ready rule apply to each, and at most one is accepted.
module hdq_snap_decide
  import hdq_pkg::*;
#(
    parameter  int unsigned LANES              = NUM_LANES,
    parameter  int unsigned SAMPLE_COUNT_WIDTH = 12,
    localparam int unsigned PairWidth          = SAMPLE_COUNT_WIDTH - 1,
    localparam int unsigned Channels           = LANES * NUM_SLOTS,
    localparam int unsigned DistanceWidth      = QUAL_WIDTH + 1
) (
    input logic clk,
    input logic rst_n,

    input logic                          tap_start,
    input logic [SAMPLE_COUNT_WIDTH-1:0] count,

    // Sources. The trigger's level, range and instances are not recorded.
    input hdq_snap_open_t [LANES-1:0] open,
    input logic                       force_record,
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_burst_trigger_t         burst_trigger,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [TIME_WIDTH-1:0]      sample_count,

    // Settings of the last arming, the PRE that an arming in this cycle brings, and the active
    // prescale, which the next arming takes
    input logic                           burst_source,
    input logic [          Channels-1:0]  trig_mask,
    input logic [SNAP_PRESCALE_WIDTH-1:0] prescale,
    input logic [     SNAP_PRE_WIDTH-1:0] pre,
    input logic [     SNAP_PRE_WIDTH-1:0] pre_plus_one,
    input logic [     SNAP_PRE_WIDTH-1:0] pre_now,
    input logic                           arm_now,
    input logic [SNAP_PRESCALE_WIDTH-1:0] prescale_active,

    // Start of a COMMIT that changes the active prescale to the shadow one
    input logic                           prescale_start,
    input logic [SNAP_PRESCALE_WIDTH-1:0] prescale_shadow,

    // Fill start, now and as a load in this cycle sees it, and the state a load sees
    input logic                          fill_now,
    input logic [SAMPLE_COUNT_WIDTH-1:0] fill_start,
    input logic                          fill_old,
    input logic [SAMPLE_COUNT_WIDTH-1:0] fill_start_next,
    input logic                          fill_old_next,
    input logic                          counting_at_load,
    input logic                          armed,

    // The accepted candidate, in the cycle it is accepted
    output logic                          accept,
    output snap_source_e                  accept_source,
    output logic [         PairWidth-1:0] accept_first,
    output logic [    SNAP_PRE_WIDTH-1:0] accept_pre,
    output logic [     CHANNEL_WIDTH-1:0] accept_channel,
    output logic [BURST_NUMBER_WIDTH-1:0] accept_number,
    output logic [     DistanceWidth-1:0] accept_distance,
    output logic [        TIME_WIDTH-1:0] accept_time,
    output logic [SAMPLE_COUNT_WIDTH-1:0] accept_period,

    // Counts of the decision, once it is done or cut short
    output logic                       report,
    output logic                       report_captured,
    output logic [SNAP_MISS_WIDTH-1:0] report_missed
);

  localparam int unsigned Width = SAMPLE_COUNT_WIDTH;
  localparam int unsigned PreWidth = SNAP_PRE_WIDTH;
  localparam int unsigned PrescaleWidth = SNAP_PRESCALE_WIDTH;
  localparam int unsigned MissWidth = SNAP_MISS_WIDTH;
  localparam int unsigned StepCandidates = 2 + NUM_SLOTS;
  localparam int unsigned StepIndexWidth = $clog2(StepCandidates);
  // Opens of one step counted up to NUM_SLOTS, and the prescale places beyond the next kept one
  localparam int unsigned PlaceWidth = $clog2(NUM_SLOTS + 1);

  function automatic logic negative(input logic [Width-1:0] difference);
    return difference[Width-1];
  endfunction

  // Opens, collected over the period in which they arrive and decided two periods later. Every
  // open of one period qualified at the same sample, four periods before.
  typedef struct packed {
    logic [Channels-1:0]                 valid;
    logic [Channels-1:0][QUAL_WIDTH-1:0] lag;
    logic [Channels-1:0][Width-1:0]      sample;
  } open_set_t;

  logic      [Channels-1:0]                 collect_valid;
  logic      [Channels-1:0][QUAL_WIDTH-1:0] collect_lag;
  logic      [   Width-1:0]                 collect_qualify;
  logic      [Channels-1:0][     Width-1:0] collect_sample;
  open_set_t                                held;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      collect_sample[channel] = collect_qualify - Width'(collect_lag[channel]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_valid   <= '0;
      collect_lag     <= '0;
      collect_qualify <= '0;
      held            <= '0;
    end else begin
      if (tap_start) begin
        collect_valid   <= '0;
        collect_qualify <= count - Width'(3);
        held.valid      <= collect_valid;
        held.lag        <= collect_lag;
        held.sample     <= collect_sample;
      end
      for (int lane = 0; lane < LANES; lane++) begin
        if (open[lane].valid) begin
          collect_valid[lane*NUM_SLOTS+32'(open[lane].slot)] <= 1'b1;
          collect_lag[lane*NUM_SLOTS+32'(open[lane].slot)]   <= open[lane].lag;
        end
      end
    end
  end

  // First pair of a record, from its reference less PRE, one sample earlier when that is odd
  function automatic logic [PairWidth-1:0] start_pair(input logic [Width-1:0] sample,
                                                      input logic [PreWidth-1:0] pre_samples);
    logic [Width-1:0] difference;
    difference = sample - Width'(pre_samples);
    return PairWidth'(difference >> 1);
  endfunction

  // First pairs of the held opens, worked out ahead so that the load only has to compare
  // them with the fill start. An arming takes its PRE at once. At a tap_start we take the
  // samples that held is loaded with, because a period that a relock cuts to one cycle
  // brings the next load in the very next cycle.
  logic [Channels-1:0][PairWidth-1:0] held_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_start <= '0;
    end else begin
      for (int channel = 0; channel < Channels; channel++) begin
        held_start[channel] <=
            start_pair(tap_start ? collect_sample[channel] : held.sample[channel], pre_now);
      end
    end
  end

  // FORCE and burst. Both are decided two tap_starts after the one before them, the FORCE on
  // the sample of that period and the bursts on the period before it. Bursts of one period are
  // candidates one after the other, and the record takes the number of the first.
  localparam int unsigned BurstCountWidth = 3;

  logic                          force_next;
  logic                          force_due;
  logic [   BurstCountWidth-1:0] bursts_next;
  logic [   BurstCountWidth-1:0] bursts_due;
  logic [BURST_NUMBER_WIDTH-1:0] number_next;
  logic [BURST_NUMBER_WIDTH-1:0] number_due;
  logic                          burst_now;
  logic [   BurstCountWidth-1:0] bursts_with_now;

  assign burst_now = burst_trigger.valid && burst_source;
  assign bursts_with_now = bursts_next + BurstCountWidth'(burst_now && bursts_next != '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      force_next  <= 1'b0;
      force_due   <= 1'b0;
      bursts_next <= '0;
      bursts_due  <= '0;
      number_next <= '0;
      number_due  <= '0;
    end else begin
      if (tap_start) begin
        force_due   <= force_next || force_record;
        force_next  <= 1'b0;
        bursts_due  <= bursts_with_now;
        bursts_next <= '0;
        number_due  <= (bursts_next == '0) ? burst_trigger.number : number_next;
      end else begin
        force_next  <= force_next || force_record;
        bursts_next <= bursts_with_now;
        if (burst_now && bursts_next == '0) begin
          number_next <= burst_trigger.number;
        end
      end
    end
  end

  // Decision of period D = count + 1, taken at its tap_start
  logic                                     decide;
  logic [    SLOT_WIDTH-1:0]                decide_step;
  logic                                     decide_force;
  logic [   BurstCountWidth-1:0]            decide_bursts;
  logic [BURST_NUMBER_WIDTH-1:0]            decide_number;
  logic [         Width-1:0]                decide_period;
  logic [     PairWidth-1:0]                decide_period_start;
  logic [     PairWidth-1:0]                decide_burst_start;
  logic [      Channels-1:0]                decide_open;
  logic [      Channels-1:0][PairWidth-1:0] decide_start;
  logic [      Channels-1:0]                decide_ready;
  logic [               1:0]                decide_first_ready;
  logic [      Channels-1:0][QUAL_WIDTH-1:0] decide_lag;
  logic [      Channels-1:0]                decide_odd;
  logic [    TIME_WIDTH-1:0]                decide_time;
  logic [ PrescaleWidth-1:0]                decide_prescale;
  logic [      PreWidth-1:0]                decide_pre;
  logic [      PreWidth-1:0]                decide_pre_plus;
  logic                                     decide_counting;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decide              <= 1'b0;
      decide_step         <= '0;
      decide_force        <= 1'b0;
      decide_bursts       <= '0;
      decide_number       <= '0;
      decide_period       <= '0;
      decide_period_start <= '0;
      decide_burst_start  <= '0;
      decide_open         <= '0;
      decide_start        <= '0;
      decide_ready        <= '0;
      decide_first_ready  <= '0;
      decide_lag          <= '0;
      decide_odd          <= '0;
      decide_time         <= '0;
      decide_prescale     <= PrescaleWidth'(1);
      decide_pre          <= '0;
      decide_pre_plus     <= PreWidth'(1);
      decide_counting     <= 1'b0;
    end else begin
      if (tap_start) begin
        decide              <= 1'b1;
        decide_step         <= '0;
        decide_force        <= force_due;
        decide_bursts       <= bursts_due;
        decide_number       <= number_due;
        decide_period       <= count + 1'b1;
        decide_period_start <= start_pair(count + 1'b1, pre);
        decide_burst_start  <= start_pair(count, pre);
        decide_open         <= held.valid & trig_mask;
        decide_lag          <= held.lag;
        decide_time         <= sample_count;
        decide_prescale     <= prescale;
        decide_pre          <= pre;
        decide_pre_plus     <= pre_plus_one;
        decide_counting     <= counting_at_load;
        // FORCE and burst are decided next cycle, when fill_start has become fill_start_next
        decide_first_ready  <= {!negative({start_pair(count, pre), 1'b0} - fill_start_next),
                                !negative({start_pair(count + 1'b1, pre), 1'b0} - fill_start_next)};
        for (int channel = 0; channel < Channels; channel++) begin
          decide_start[channel] <= held_start[channel];
          decide_ready[channel] <= fill_old_next ||
              !negative({held_start[channel], 1'b0} - fill_start_next);
          decide_odd[channel]   <= held.sample[channel][0] ^ pre[0];
        end
      end else begin
        decide_step <= decide_step + 1'b1;
        if (decide_step == SLOT_WIDTH'(NUM_SLOTS - 1)) begin
          decide <= 1'b0;
        end
      end
    end
  end

  function automatic logic [PrescaleWidth-1:0] divisor_of(input logic [PrescaleWidth-1:0] n);
    return (n == '0) ? PrescaleWidth'(1) : n;
  endfunction

  // Opens to go before the next kept one, after `opens` more opens (at most NUM_SLOTS) under
  // divisor n
  function automatic logic [PrescaleWidth-1:0] advance(input logic [PrescaleWidth-1:0] to_go,
                                                       input logic [PlaceWidth-1:0] opens,
                                                       input logic [PrescaleWidth-1:0] n);
    logic [PrescaleWidth-1:0] beyond;
    logic [PrescaleWidth-1:0] into;
    beyond = PrescaleWidth'(opens) - to_go;
    unique case (n)
      PrescaleWidth'(1): into = '0;
      PrescaleWidth'(2): into = {{(PrescaleWidth - 1) {1'b0}}, beyond[0]};
      PrescaleWidth'(3): into = (beyond == PrescaleWidth'(3)) ? '0 : beyond;
      default: into = beyond;
    endcase
    return (PrescaleWidth'(opens) < to_go) ? to_go - PrescaleWidth'(opens) : n - into;
  endfunction

  // Candidates of one step: FORCE and burst in the first, then the opens of this step's slot
  // by lane. Prescale keeps the open whose number since the fill start is a multiple of N,
  // and we track how many opens are left to the next kept one.
  logic [PrescaleWidth-1:0]                                left;
  logic [PrescaleWidth-1:0]                                divisor;
  logic [StepCandidates-1:0]                               step_valid;
  logic [StepCandidates-1:0]                               step_kept;
  logic [StepCandidates-1:0]                               step_ready;
  logic [StepCandidates-1:0]                               step_accept;
  logic [StepCandidates-1:0][PairWidth-1:0]                step_start;
  logic [    NUM_SLOTS-1:0]                                step_open;
  logic [    NUM_SLOTS-1:0][PairWidth-1:0]                 step_open_start;
  logic [    NUM_SLOTS-1:0]                                step_open_ready;
  logic [    PlaceWidth-1:0]                               opens_now;
  logic                                                    taken;
  logic                                                    free;
  logic                                                    counting;

  // The prescale of an arming reaches the decisions loaded after it, like the other settings
  assign divisor = divisor_of(decide_prescale);
  assign counting = decide_counting;
  assign free = armed && !taken;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_open[slot]       = decide_open[32'(decide_step)*NUM_SLOTS+slot];
      step_open_start[slot] = decide_start[32'(decide_step)*NUM_SLOTS+slot];
      step_open_ready[slot] = decide_ready[32'(decide_step)*NUM_SLOTS+slot];
    end
    step_valid    = '0;
    step_valid[0] = decide && counting && decide_step == '0 && decide_force;
    step_valid[1] = decide && counting && decide_step == '0 && decide_bursts != '0;
    step_start    = '0;
    step_start[0] = decide_period_start;
    step_start[1] = decide_burst_start;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_valid[2+slot] = decide && counting && step_open[slot];
      step_start[2+slot] = step_open_start[slot];
    end
  end

  // The j-th open of the step (from 1) is kept when left is at most j and j - left is a
  // multiple of N. Both are small, so we compare left with constants and take no full add.
  logic left_small;

  assign left_small = left < PrescaleWidth'(1 << PlaceWidth);

  always_comb begin
    logic [PlaceWidth-1:0] place;
    step_kept = step_valid;
    opens_now = '0;
    place     = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (step_valid[2+slot]) begin
        opens_now = opens_now + 1'b1;
        place = opens_now - left[2:0];
        step_kept[2+slot] = left_small && left[2:0] <= opens_now &&
            (place == '0 || divisor == PrescaleWidth'(1) ||
             (place == PlaceWidth'(2) && divisor == PrescaleWidth'(2)) ||
             (place == PlaceWidth'(3) && divisor == PrescaleWidth'(3)));
      end
    end
  end

  always_comb begin
    logic free_here;
    free_here = free;
    step_ready[0] = fill_old || decide_first_ready[0];
    step_ready[1] = fill_old || decide_first_ready[1];
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      step_ready[2+slot] = step_open_ready[slot];
    end
    for (int index = 0; index < StepCandidates; index++) begin
      step_accept[index] = free_here && step_kept[index] && step_ready[index];
      free_here          = free_here && !step_accept[index];
    end
  end

  // Outcome of the step
  logic [     MissWidth-1:0] missed_step;
  logic [     MissWidth-1:0] missed_sum;
  logic                      accepted;
  logic [StepIndexWidth-1:0] accept_index;
  logic                      decision_end;

  // A sample period cut short by a relock ends the decision early. The steps done so far are
  // reported, and the opens of the lanes still to come are not decided.
  logic decision_cut;

  assign decision_end = decide && decide_step == SLOT_WIDTH'(NUM_SLOTS - 1);
  assign decision_cut = decide && tap_start && !decision_end;

  always_comb begin
    missed_step  = '0;
    accepted       = 1'b0;
    accept_index = '0;
    for (int index = 0; index < StepCandidates; index++) begin
      if (step_kept[index] && !step_accept[index]) begin
        missed_step = missed_step + 1'b1;
      end
    end
    // Later bursts of the period share the first one's reference, so they are missed
    if (step_valid[1]) begin
      missed_step = missed_step + MissWidth'(decide_bursts - 1'b1);
    end
    for (int index = StepCandidates - 1; index >= 0; index--) begin
      if (step_accept[index]) begin
        accepted       = 1'b1;
        accept_index = StepIndexWidth'(index);
      end
    end
  end

  // Opens of the next step, counted a cycle ahead from what the decision holds or loads, so
  // that the prescale counts below start from a flop and not from the step's lane select
  function automatic logic [PlaceWidth-1:0] opens_of(input logic [NUM_SLOTS-1:0] valid);
    logic [PlaceWidth-1:0] total;
    total = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      total = total + PlaceWidth'(valid[slot]);
    end
    return total;
  endfunction

  logic [PlaceWidth-1:0] counted_opens;
  logic [PlaceWidth-1:0] counted_opens_next;
  logic [SLOT_WIDTH-1:0] step_following;

  assign step_following = decide_step + 1'b1;

  always_comb begin
    logic [ Channels-1:0] load_open;
    logic [NUM_SLOTS-1:0] lane_open;
    load_open = held.valid & trig_mask;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      lane_open[slot] = tap_start ? load_open[slot] :
          decide_open[32'(step_following)*NUM_SLOTS+slot];
    end
    if (tap_start) begin
      counted_opens_next = counting_at_load ? opens_of(lane_open) : '0;
    end else if (decide && counting && decide_step != SLOT_WIDTH'(NUM_SLOTS - 1)) begin
      counted_opens_next = opens_of(lane_open);
    end else begin
      counted_opens_next = '0;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counted_opens <= '0;
    end else begin
      counted_opens <= counted_opens_next;
    end
  end

  // The numbering runs from the fill start to the next one, and a decision before that fill
  // start takes the prescale of a later arming. So we keep the count under the armed prescale,
  // which the next decision loads, and under the active prescale, which an arming takes.
  logic [PrescaleWidth-1:0] counted;
  logic [PrescaleWidth-1:0] armed_left;
  logic [PrescaleWidth-1:0] armed_left_kept;
  logic [PrescaleWidth-1:0] armed_left_next;
  logic [PrescaleWidth-1:0] active_divisor;
  logic [PrescaleWidth-1:0] active_divisor_now;
  logic                     active_change;
  logic [PrescaleWidth-1:0] active_left;
  logic [PrescaleWidth-1:0] active_left_next;
  logic [PrescaleWidth-1:0] change_left;
  logic [PrescaleWidth-1:0] change_divisor;

  assign counted = PrescaleWidth'(counted_opens);
  assign active_divisor_now = divisor_of(prescale_active);
  assign active_change = active_divisor_now != active_divisor;

  // A new active prescale takes over the count worked out under it since the COMMIT started
  always_comb begin
    if (active_change) begin
      active_left_next = advance(change_left, PlaceWidth'(counted), change_divisor);
    end else begin
      active_left_next = advance(active_left, PlaceWidth'(counted), active_divisor);
    end
    // A decision loaded in the arming cycle still takes the prescale armed before it
    armed_left_kept = advance(armed_left, PlaceWidth'(counted), divisor_of(prescale));
    armed_left_next = arm_now ? active_left_next : armed_left_kept;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_left     <= PrescaleWidth'(1);
      active_divisor <= PrescaleWidth'(1);
      active_left    <= PrescaleWidth'(1);
    end else begin
      active_divisor <= active_divisor_now;
      if (fill_now) begin
        armed_left  <= arm_now ? active_divisor_now : divisor_of(prescale);
        active_left <= active_divisor_now;
      end else begin
        armed_left  <= armed_left_next;
        active_left <= active_left_next;
      end
    end
  end

  // Opens counted since the fill start. The low half passes its carry to the high half a
  // cycle later, so the count is the two halves plus that carry.
  localparam int unsigned OpensWidth = SNAP_OPENS_WIDTH;
  localparam int unsigned OpensLowWidth = PrescaleWidth;
  localparam int unsigned OpensHighWidth = OpensWidth - OpensLowWidth;

  logic [ OpensLowWidth-1:0] opens_low;
  logic [OpensHighWidth-1:0] opens_high;
  logic                      opens_carry;
  logic [   OpensLowWidth:0] opens_low_sum;

  assign opens_low_sum = {1'b0, opens_low} + {1'b0, counted};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      opens_low   <= '0;
      opens_high  <= '0;
      opens_carry <= 1'b0;
    end else if (fill_now) begin
      opens_low   <= '0;
      opens_high  <= '0;
      opens_carry <= 1'b0;
    end else begin
      opens_low   <= opens_low_sum[OpensLowWidth-1:0];
      opens_high  <= opens_high + OpensHighWidth'(opens_carry);
      opens_carry <= opens_low_sum[OpensLowWidth];
    end
  end

  // Count under a new prescale. Control holds a COMMIT that changes SNAP_PRESCALE on the bus
  // for SNAP_PRESCALE_HOLD_CYCLES and starts us in its setup phase. We divide a copy of the
  // opens so far by the new divisor N, one quotient bit a cycle, and count the opens after
  // the copy under N in change_left. With remainder r, the count to go is then change_left - r
  // when that is positive and change_left + N - r otherwise. A fill start clears the copy and
  // the remainder, so the count starts again from it. Both candidates and their compare are
  // taken a cycle ahead from the next count, so the combine cycle only selects and advances.
  typedef enum logic [2:0] {
    CHANGE_IDLE,
    CHANGE_DIVIDE,
    CHANGE_COMPLEMENT,
    CHANGE_PREPARE,
    CHANGE_COMBINE,
    CHANGE_READY
  } change_state_e;

  localparam int unsigned DivideStepWidth = $clog2(OpensWidth + 1);

  change_state_e                       change_state;
  logic          [     OpensWidth-1:0] dividend;
  logic          [  PrescaleWidth-1:0] remainder;
  logic          [  PrescaleWidth-1:0] complement;
  logic          [DivideStepWidth-1:0] divide_steps;
  logic          [  PrescaleWidth-1:0] shadow_divisor;
  logic          [  PrescaleWidth-1:0] start_left;
  logic          [    PrescaleWidth:0] partial;
  logic          [  PrescaleWidth+1:0] partial_less;
  logic          [  PrescaleWidth-1:0] remainder_next;
  logic          [  PrescaleWidth-1:0] change_left_next;
  logic          [  PrescaleWidth-1:0] remainder_kept;
  logic          [  PrescaleWidth-1:0] complement_kept;
  logic                                combine_less;
  logic          [  PrescaleWidth-1:0] combine_less_left;
  logic          [  PrescaleWidth-1:0] combine_more_left;

  assign shadow_divisor = divisor_of(prescale_shadow);
  assign start_left = fill_now ? shadow_divisor : advance(
      shadow_divisor, PlaceWidth'(counted), shadow_divisor
  );
  assign partial = {remainder, dividend[OpensWidth-1]};
  assign partial_less = {1'b0, partial} - {2'b00, change_divisor};
  assign remainder_next = partial_less[PrescaleWidth+1] ? partial[PrescaleWidth-1:0] :
      partial_less[PrescaleWidth-1:0];
  // Count and remainder as the next cycle holds them
  assign change_left_next = fill_now ? change_divisor :
      advance(change_left, PlaceWidth'(counted), change_divisor);
  assign remainder_kept = fill_now ? '0 : remainder;
  assign complement_kept = fill_now ? change_divisor : complement;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      change_state      <= CHANGE_IDLE;
      change_divisor    <= PrescaleWidth'(1);
      change_left       <= PrescaleWidth'(1);
      divide_steps      <= '0;
      dividend          <= '0;
      remainder         <= '0;
      complement        <= '0;
      combine_less      <= 1'b0;
      combine_less_left <= '0;
      combine_more_left <= '0;
    end else if (prescale_start) begin
      change_state   <= CHANGE_DIVIDE;
      change_divisor <= shadow_divisor;
      change_left    <= start_left;
      divide_steps   <= DivideStepWidth'(OpensWidth);
      dividend       <= fill_now ? '0 : {opens_high + OpensHighWidth'(opens_carry), opens_low};
      remainder      <= '0;
    end else begin
      unique case (change_state)
        CHANGE_DIVIDE: begin
          dividend     <= dividend << 1;
          remainder    <= remainder_next;
          divide_steps <= divide_steps - 1'b1;
          if (divide_steps == DivideStepWidth'(1)) begin
            change_state <= CHANGE_COMPLEMENT;
          end
        end
        CHANGE_COMPLEMENT: begin
          complement   <= change_divisor - remainder;
          change_state <= CHANGE_PREPARE;
        end
        CHANGE_PREPARE: begin
          combine_less      <= remainder_kept < change_left_next;
          combine_less_left <= change_left_next - remainder_kept;
          combine_more_left <= change_left_next + complement_kept;
          change_state      <= CHANGE_COMBINE;
        end
        CHANGE_COMBINE: change_state <= CHANGE_READY;
        CHANGE_READY: begin
          if (active_change) begin
            change_state <= CHANGE_IDLE;
          end
        end

        // Codes 6 and 7 name no state, so no value reaches this arm
        /* verilator coverage_off */
        default: change_state <= CHANGE_IDLE;
        /* verilator coverage_on */
      endcase
      if (change_state == CHANGE_COMBINE && !fill_now) begin
        change_left <= advance(combine_less ? combine_less_left : combine_more_left,
                               PlaceWidth'(counted), change_divisor);
      end else begin
        change_left <= change_left_next;
      end
      if (fill_now) begin
        dividend   <= '0;
        remainder  <= '0;
        complement <= change_divisor;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left       <= PrescaleWidth'(1);
      taken      <= 1'b0;
      missed_sum <= '0;
    end else begin
      if (fill_now) begin
        left <= divisor_of(prescale);
      end else if (tap_start) begin
        left <= armed_left_kept;
      end else if (decide && counting) begin
        left <= advance(left, opens_now, divisor);
      end
      if (tap_start) begin
        taken      <= 1'b0;
        missed_sum <= '0;
      end else if (decide) begin
        taken      <= taken || accepted;
        missed_sum <= missed_sum + missed_step;
      end
    end
  end

  // The accepted candidate
  logic [CHANNEL_WIDTH-1:0] accept_open_channel;
  logic                     accept_odd;
  logic [    PairWidth-1:0] accept_first_pair;

  always_comb begin
    accept_first_pair = '0;
    for (int index = 0; index < StepCandidates; index++) begin
      if (step_accept[index]) begin
        accept_first_pair = step_start[index];
      end
    end
  end

  assign accept_open_channel = {LANE_WIDTH'(decide_step), SLOT_WIDTH'(accept_index - StepIndexWidth'(2))};

  always_comb begin
    unique case (accept_index)
      StepIndexWidth'(0): accept_odd = decide_period[0] ^ decide_pre[0];
      StepIndexWidth'(1): accept_odd = !(decide_period[0] ^ decide_pre[0]);
      default: accept_odd = decide_odd[accept_open_channel];
    endcase
  end


  // The accepted candidate's record fields
  always_comb begin
    accept          = decide && accepted;
    accept_first    = accept_first_pair;
    accept_pre      = accept_odd ? decide_pre_plus : decide_pre;
    accept_time     = decide_time;
    accept_period   = decide_period;
    accept_channel  = '0;
    accept_number   = '0;
    accept_distance = '0;
    unique case (accept_index)
      StepIndexWidth'(0): accept_source = SOURCE_FORCE;
      StepIndexWidth'(1): begin
        accept_source   = SOURCE_BURST;
        accept_number   = decide_number;
        accept_distance = DistanceWidth'(1);
      end
      default: begin
        accept_source   = SOURCE_OPEN;
        accept_channel  = accept_open_channel;
        accept_distance = DistanceWidth'(SNAP_OPEN_DECISION) +
            DistanceWidth'(decide_lag[accept_open_channel]);
      end
    endcase
  end

  assign report          = decision_end || decision_cut;
  assign report_captured = taken || accepted;
  assign report_missed   = missed_sum + missed_step;

`ifndef SYNTHESIS
  // Periods since the fill start, kept apart from the design's own count for the ready check
  longint unsigned armed_periods;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_periods <= 0;
    end else if (fill_now) begin
      armed_periods <= 0;
    end else if (tap_start) begin
      armed_periods <= armed_periods + 1;
    end
  end

  // Assertions
  // The record's first sample is at or after the fill start: the decision period is at most
  // as far from it as from the fill start
  a_accept_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      accept |-> armed && !taken && (step_accept & ~step_kept) == '0 &&
      longint'(Width'(decide_period - {accept_first_pair, 1'b0})) <= armed_periods)
  else $error("hdq_snap_decide: candidate accepted against the ready rule");

  // Every load takes first pairs worked out from its own held samples and PRE
  logic [Channels-1:0][PairWidth-1:0] held_start_due;

  always_comb begin
    for (int channel = 0; channel < Channels; channel++) begin
      held_start_due[channel] = start_pair(held.sample[channel], pre);
    end
  end

  a_held_start_current :
  assert property (@(posedge clk) disable iff (!rst_n) tap_start |-> held_start == held_start_due)
  else $error("hdq_snap_decide: a load took first pairs of an earlier held set or PRE");

  // FORCE and burst readiness, registered at the load, against the fill start of the step
  a_first_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide && decide_step == '0 |->
      decide_first_ready[0] == !negative({decide_period_start, 1'b0} - fill_start) &&
      decide_first_ready[1] == !negative({decide_burst_start, 1'b0} - fill_start))
  else $error("hdq_snap_decide: FORCE or burst readiness differs from the fill start");

  a_one_accept :
  assert property (@(posedge clk) disable iff (!rst_n) decide && taken |-> !accepted)
  else $error("hdq_snap_decide: two candidates accepted in one decision");

  a_one_hot_accept :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(step_accept))
  else $error("hdq_snap_decide: %b accepted in one step", step_accept);

  a_counted_ahead :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted == ((decide && counting) ? PrescaleWidth'(opens_now) : '0))
  else $error("hdq_snap_decide: %0d opens counted ahead for a step of %0d", counted, opens_now);

  // The prescale count is loaded at a fill start before any decision counts, so its reset
  // value is never read
  logic left_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      left_loaded <= 1'b0;
    end else if (fill_now) begin
      left_loaded <= 1'b1;
    end
  end

  a_left_loaded :
  assert property (@(posedge clk) disable iff (!rst_n) decide && counting |-> left_loaded)
  else $error("hdq_snap_decide: a decision counted before the first fill start");

  // The hold of the COMMIT covers the division, so the count under the new prescale is ready
  // when the prescale becomes active, and no COMMIT starts while we divide
  a_change_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      active_change |-> change_state == CHANGE_READY && change_divisor == active_divisor_now)
  else $error("hdq_snap_decide: new prescale active before its count was worked out");

  a_change_start_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      prescale_start |-> change_state == CHANGE_IDLE || change_state == CHANGE_READY)
  else $error("hdq_snap_decide: a prescale change started while the last one was divided");
`endif

`ifdef FORMAL
  logic formal_left_loaded;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      formal_left_loaded <= 1'b0;
    end else if (fill_now) begin
      formal_left_loaded <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && decide && counting) begin
      assert (formal_left_loaded);
    end
    if (rst_n) begin
      assert (counted == ((decide && counting) ? PrescaleWidth'(opens_now) : '0));
    end
  end

  always_comb begin
    if (rst_n && decide && decide_step == '0) begin
      assert (decide_first_ready[0] == !negative({decide_period_start, 1'b0} - fill_start));
      assert (decide_first_ready[1] == !negative({decide_burst_start, 1'b0} - fill_start));
    end
  end
`endif

endmodule
