// Gated block-average baseline of the four channels of one lane.
// We sum each channel's samples in index-aligned blocks of 2^B and decide a block when
// the trigger's gate for its last sample comes back. Accepted sums enter an eight-block
// window whose mean moves the level directly or, after a hold-off, by at most the slew
// step. The level in use is switched only at block starts, and a block's result is
// offered to them from 2^B + 1 sample periods after its last sample, which is the start
// of the block after next unless a TIME_SET load moved the index.
module hdq_baseline
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0
) (
    input logic clk,
    input logic rst_n,

    // The unit reads only its own fields of the shared structs
    /* verilator lint_off UNUSEDSIGNAL */
    input hdq_cfg_t                  cfg,
    input logic      [NUM_SLOTS-1:0] ch_restart,
    input hdq_time_t                 time_code,
    /* verilator lint_on UNUSEDSIGNAL */

    input hdq_sample_t sample,
    input hdq_gate_t   gate,

    output hdq_bl_sample_t                                   bl_sample,
    output logic           [NUM_SLOTS-1:0][SAMPLE_WIDTH-1:0] baseline
);

  localparam int unsigned ShiftWidth = 3;
  localparam int unsigned MinShift = 3;
  localparam int unsigned MaxShift = 6;
  localparam int unsigned SlewWidth = 16;
  localparam int unsigned BlockSumWidth = SAMPLE_WIDTH + MaxShift;
  localparam int unsigned WindowAddrWidth = $clog2(BASELINE_BLOCKS);
  localparam int unsigned WindowCountWidth = WindowAddrWidth + 1;
  localparam int unsigned WindowSumWidth = BlockSumWidth + WindowAddrWidth;
  localparam int unsigned StepWidth = BASELINE_WIDTH + 1;
  localparam int unsigned NumRecords = 2;
  localparam int unsigned StageRead = 1;
  localparam int unsigned StageAccept = 2;
  localparam int unsigned StageWindow = 3;
  localparam int unsigned StageTarget = 4;
  localparam int unsigned StageSlew = 5;
  localparam int unsigned StageLevel = 6;
  localparam int unsigned StageRound = 7;
  localparam int unsigned NumOpStages = StageRound;
  localparam logic [WindowCountWidth-1:0] WindowFull = WindowCountWidth'(BASELINE_BLOCKS);
  // Gates still to come for the summed samples of a slot. The decision of a block must
  // be in use 2^3 + 1 periods after its last sample, so fewer than 16 are ever due.
  localparam int unsigned GateDueWidth = 4;
  // Cycle stamps, which span at most 4 * (2^6 + 1) cycles
  localparam int unsigned StampWidth = 10;

  typedef logic [INDEX_WIDTH-1:0] index_t;
  typedef logic [ShiftWidth-1:0] shift_t;
  typedef logic [SlewWidth-1:0] slew_t;
  typedef logic signed [BlockSumWidth-1:0] block_sum_t;
  typedef logic signed [WindowSumWidth-1:0] window_sum_t;
  typedef logic signed [BASELINE_WIDTH-1:0] level_t;
  typedef logic signed [StepWidth-1:0] step_t;
  typedef logic signed [SAMPLE_WIDTH-1:0] sample_t;
  typedef logic [GateDueWidth-1:0] gate_due_t;
  typedef logic [StampWidth-1:0] stamp_t;

  // One block of one channel. The input side fills it and the gate side marks it, and it
  // stays live until its last gate decides it or it can no longer be accepted. It keeps
  // the B and slew it was started with, since a restart may change both while the
  // block still waits for its gates. Gates come back in sample order, so a block first
  // lets pass the gates still due for samples before its own (stale), which a TIME_SET
  // load can give the same indices. ready_at is the input cycle from which its result
  // may be used.
  typedef struct packed {
    logic       live;
    index_t     start;
    shift_t     shift;
    slew_t      slew;
    block_sum_t sum;
    logic       complete;
    logic       gated;
    logic       holdoff;
    logic       discarded;
    gate_due_t  stale;
    stamp_t     ready_at;
  } block_record_t;

  // One step of the window and level pipeline, one channel per cycle
  typedef struct packed {
    logic                        valid;
    logic [SLOT_WIDTH-1:0]       slot;
    logic                        decide;
    stamp_t                      ready_at;
    logic                        accept_normal;
    logic                        accept_filling;
    block_sum_t                  sum;
    shift_t                      shift;
    slew_t                       slew;
    logic                        clear;
    logic                        holdoff_end;
    logic                        accept;
    logic                        filling;
    logic                        completes;
    logic [WindowAddrWidth-1:0]  write_addr;
    logic [WindowCountWidth-1:0] count;
    block_sum_t                  oldest;
    block_sum_t                  delta;
    window_sum_t                 window_sum;
    level_t                      target;
    level_t                      level;
    step_t                       level_up;
    step_t                       level_down;
    logic                        step_over;
    logic                        step_under;
  } window_op_t;

  function automatic index_t block_mask(input shift_t shift);
    return index_t'((1 << shift) - 1);
  endfunction

  // Per-channel state
  block_record_t [NUM_SLOTS-1:0][      NumRecords-1:0] records;
  logic          [NUM_SLOTS-1:0]                       current_record;
  index_t        [NUM_SLOTS-1:0]                       last_index;
  logic          [NUM_SLOTS-1:0]                       holdoff_last;
  logic          [NUM_SLOTS-1:0]                       clear_pending;
  logic          [NUM_SLOTS-1:0]                       recovery;
  logic          [NUM_SLOTS-1:0][WindowCountWidth-1:0] window_count;
  logic          [NUM_SLOTS-1:0][ WindowAddrWidth-1:0] window_addr;
  window_sum_t   [NUM_SLOTS-1:0]                       window_sum;
  block_sum_t    [NUM_SLOTS-1:0][ BASELINE_BLOCKS-1:0] window_block;
  level_t        [NUM_SLOTS-1:0]                       level;
  sample_t       [NUM_SLOTS-1:0]                       level_rounded;
  logic          [NUM_SLOTS-1:0]                       settled_state;
  sample_t       [NUM_SLOTS-1:0]                       level_prior;
  logic          [NUM_SLOTS-1:0]                       settled_prior;
  stamp_t        [NUM_SLOTS-1:0]                       wait_left;
  gate_due_t     [NUM_SLOTS-1:0]                       gates_due;
  stamp_t                                              cycle_count;
  sample_t       [NUM_SLOTS-1:0]                       level_used;
  logic          [NUM_SLOTS-1:0]                       settled_used;
  logic          [NUM_SLOTS-1:0]                       level_held;

  window_op_t    [NumOpStages:1]                       op;

  // Input side. The sample is registered once before its block sum is taken, and its
  // block's running sum is read a cycle early to keep the record mux off the adder. The
  // channel's previous sample was written back three cycles before that read.
  typedef struct packed {
    logic                  valid;
    logic [SLOT_WIDTH-1:0] slot;
    index_t                index;
    sample_t               x;
    logic                  saturated;
    shift_t                shift;
    slew_t                 slew;
    logic                  first;
    logic                  last;
    block_sum_t            sum_before;
    logic                  acq;
    logic                  current;
    logic                  open;
    logic                  awaiting;
    logic                  follows;
  } block_input_t;

  logic          [SLOT_WIDTH-1:0] in_slot;
  shift_t                         in_shift;
  index_t                         in_offset;
  logic                           in_first;
  logic                           in_current;
  /* verilator lint_off UNUSEDSIGNAL */
  block_record_t                  in_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           in_dropped;
  logic                           in_cut;
  index_t                         in_start;
  logic                           in_follows;
  block_input_t                   staged;
  logic                           staged_continues;
  block_sum_t                     staged_sum;
  logic                           staged_target;
  gate_due_t                      staged_stale;

  assign in_slot   = sample.slot;
  assign in_shift  = cfg.ch[LANE*NUM_SLOTS+32'(in_slot)].baseline_shift;
  assign in_offset = sample.index & block_mask(in_shift);
  assign in_first  = in_offset == '0;

  // Gate side
  logic          [SLOT_WIDTH-1:0] gate_slot;
  logic          [NumRecords-1:0] gate_hit;
  logic          [NumRecords-1:0] gate_last;
  /* verilator lint_off UNUSEDSIGNAL */
  block_record_t                  decided_record;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                           holdoff_end;
  logic                           pending_clear_now;
  window_op_t                     new_op;

  assign gate_slot = gate.slot;

  always_comb begin
    gate_hit = '0;
    gate_last = '0;
    decided_record = '0;
    for (int record = 0; record < NumRecords; record++) begin
      block_record_t candidate;
      index_t mask;
      candidate = records[gate_slot][record];
      mask = block_mask(candidate.shift);
      if (gate.valid && candidate.live && candidate.stale == '0 &&
          (gate.index & ~mask) == candidate.start) begin
        gate_hit[record] = 1'b1;
        if ((gate.index & mask) == mask) begin
          gate_last[record] = 1'b1;
          decided_record = candidate;
        end
      end
    end

    holdoff_end = gate.valid && holdoff_last[gate_slot] && !gate.holdoff;

    // A restart empties the window with the channel's next gate, ahead of any block
    // that starts after it
    pending_clear_now = gate.valid && clear_pending[gate_slot];

    new_op = '0;
    new_op.slot = gate_slot;
    new_op.decide = |gate_last;
    new_op.ready_at = decided_record.ready_at;
    new_op.accept_normal = decided_record.complete &&
        !decided_record.gated && !gate.gate && !decided_record.discarded && !gate.reacquire;
    new_op.accept_filling = decided_record.complete &&
        !decided_record.holdoff && !gate.holdoff && !decided_record.discarded && !gate.reacquire;
    new_op.sum = decided_record.sum;
    new_op.shift = decided_record.shift;
    new_op.slew = decided_record.slew;
    new_op.clear = gate.valid && (gate.reacquire || pending_clear_now);
    new_op.holdoff_end = holdoff_end;
    new_op.valid = gate.valid && (new_op.decide || new_op.clear || holdoff_end);
  end

  // We decide on the current record a cycle before the sample is summed, to keep the slot
  // mux off the record writes. A valid staged sample always has another slot, so in between
  // only the channel's gate or restart can drop that record, or at a lock an invalid staged
  // sample of the same slot can drop an open block. Those drops are applied here too.
  assign in_current = current_record[in_slot];
  assign in_record = records[in_slot][in_current];
  assign in_dropped = ch_restart[in_slot] || (gate_slot == in_slot && gate_last[in_current]);
  assign in_cut = !staged.valid && staged.slot == in_slot;
  assign in_start = sample.index & ~block_mask(in_shift);
  assign in_follows = in_record.shift == in_shift && in_record.start == in_start &&
      sample.index == last_index[in_slot] + 1'b1;

  // A block start stages a zero running sum, so that its first sample takes the same add as
  // the rest and the start flag, which fans out to every record, stays off the carry chain.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      staged <= '0;
    end else begin
      staged <= '{
          valid: sample.valid,
          slot: in_slot,
          index: sample.index,
          x: sample.x,
          saturated: sample.saturated,
          shift: in_shift,
          slew: cfg.ch[LANE*NUM_SLOTS+32'(in_slot)].baseline_slew,
          first: in_first,
          last: in_offset == block_mask(in_shift),
          sum_before: in_first ? '0 : in_record.sum,
          acq: sample.acq,
          current: in_current,
          open: in_record.live && !in_record.complete && !in_dropped && !in_cut,
          awaiting: in_record.live && in_record.complete && !in_dropped,
          follows: in_follows
      };
    end
  end

  assign staged_continues = staged.open && staged.follows;
  assign staged_sum = staged.sum_before + BlockSumWidth'(staged.x);

  // A new block replaces the current one unless that one waits for its gates. A load can
  // start a block while the block before it still waits, and the current block is then
  // the one the load cut.
  assign staged_target = staged.awaiting ? !staged.current : staged.current;
  assign staged_stale = gates_due[staged.slot] -
      gate_due_t'(gate.valid && gate.slot == staged.slot);

  // Block records
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      records        <= '0;
      current_record <= '0;
      last_index     <= '0;
      holdoff_last   <= '0;
      clear_pending  <= '0;
    end else begin
      block_record_t [NUM_SLOTS-1:0][NumRecords-1:0] next;
      next = records;

      // Gate marks and decisions
      if (gate.valid) begin
        holdoff_last[gate_slot] <= gate.holdoff;
        for (int record = 0; record < NumRecords; record++) begin
          if (records[gate_slot][record].stale != '0) begin
            next[gate_slot][record].stale = records[gate_slot][record].stale - 1'b1;
          end
          if (gate_hit[record]) begin
            next[gate_slot][record].gated = records[gate_slot][record].gated || gate.gate;
            next[gate_slot][record].holdoff = records[gate_slot][record].holdoff || gate.holdoff;
            next[gate_slot][record].discarded = records[gate_slot][record].discarded ||
                gate.reacquire;
          end
          if (gate_last[record]) begin
            next[gate_slot][record].live = 1'b0;
          end
        end
      end

      // Block sums
      if (staged.valid) begin
        last_index[staged.slot] <= staged.index;
        if (staged.first) begin
          // A block still open here was cut by a load and can never complete
          if (staged.open) begin
            next[staged.slot][staged.current].live = 1'b0;
          end
          next[staged.slot][staged_target] = '{
              live: !staged.saturated,
              start: staged.index,
              shift: staged.shift,
              slew: staged.slew,
              sum: staged_sum,
              complete: 1'b0,
              gated: 1'b0,
              holdoff: 1'b0,
              discarded: 1'b0,
              stale: staged_stale,
              ready_at: '0
          };
          current_record[staged.slot] <= staged_target;
        end else if (staged_continues) begin
          next[staged.slot][staged.current].sum = staged_sum;
          next[staged.slot][staged.current].live =
              next[staged.slot][staged.current].live && !staged.saturated;
          next[staged.slot][staged.current].complete = staged.last;
          // The last sample entered a cycle ago, and the start of the block after next
          // enters 2^B + 1 periods after it
          next[staged.slot][staged.current].ready_at =
              cycle_count + (stamp_t'(NUM_SLOTS) << staged.shift) + stamp_t'(NUM_SLOTS - 1);
        end else if (staged.open) begin
          next[staged.slot][staged.current].live = 1'b0;
        end
      end else if (staged.open) begin
        next[staged.slot][staged.current].live = 1'b0;
      end

      // Restart: every block not decided yet is dropped, including one that the sample
      // before the restart has just opened. The sample at the input in this cycle is
      // summed in the next one, so its block already belongs to the new settings.
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (ch_restart[slot]) begin
          for (int record = 0; record < NumRecords; record++) begin
            next[slot][record].live = 1'b0;
          end
        end
      end

      records <= next;

      // A restart in this cycle needs its own clear, even if a gate takes an older one
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (ch_restart[slot]) begin
          clear_pending[slot] <= 1'b1;
        end else if (pending_clear_now && gate_slot == SLOT_WIDTH'(slot)) begin
          clear_pending[slot] <= 1'b0;
        end
      end
    end
  end

  // Gates due and cycle count
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gates_due   <= '0;
      cycle_count <= '0;
    end else begin
      cycle_count <= cycle_count + 1'b1;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        gates_due[slot] <= gates_due[slot] +
            gate_due_t'(staged.valid && staged.slot == SLOT_WIDTH'(slot)) -
            gate_due_t'(gate.valid && gate_slot == SLOT_WIDTH'(slot));
      end
    end
  end

  // Window and level pipeline. Stage k works on op[k] and hands done[k] on.
  window_op_t [NumOpStages:1] done;

  always_comb begin
    done = op;

    // Window occupancy and the block that would leave
    done[StageRead].count = op[StageRead].clear ? '0 : window_count[op[StageRead].slot];
    done[StageRead].write_addr = op[StageRead].clear ? '0 : window_addr[op[StageRead].slot];
    done[StageRead].oldest = window_block[op[StageRead].slot][done[StageRead].write_addr];

    // Acceptance and the change of the window sum
    done[StageAccept].filling = op[StageAccept].count < WindowFull;
    done[StageAccept].accept = op[StageAccept].decide && (done[StageAccept].filling ?
        op[StageAccept].accept_filling : op[StageAccept].accept_normal);
    done[StageAccept].completes = done[StageAccept].accept &&
        op[StageAccept].count == WindowFull - 1'b1;
    done[StageAccept].delta = (op[StageAccept].count == WindowFull) ?
        op[StageAccept].sum - op[StageAccept].oldest : op[StageAccept].sum;
    done[StageAccept].window_sum = op[StageAccept].clear ? '0 : window_sum[op[StageAccept].slot];

    // Window sum
    done[StageWindow].window_sum = op[StageWindow].window_sum +
        WindowSumWidth'(op[StageWindow].delta);

    // Target, and the current level moved by one slew step either way
    done[StageTarget].target = level_t'(op[StageTarget].window_sum >>>
                                        (op[StageTarget].shift - 1'b1));
    done[StageTarget].level = level[op[StageTarget].slot];
    done[StageTarget].level_up = StepWidth'(done[StageTarget].level) +
        StepWidth'(op[StageTarget].slew);
    done[StageTarget].level_down = StepWidth'(done[StageTarget].level) -
        StepWidth'(op[StageTarget].slew);

    // Slew limit
    done[StageSlew].step_over = StepWidth'(op[StageSlew].target) > op[StageSlew].level_up;
    done[StageSlew].step_under = StepWidth'(op[StageSlew].target) < op[StageSlew].level_down;

    // New level. While the window fills, the level waits for the eighth block.
    if (op[StageLevel].accept && op[StageLevel].filling) begin
      if (op[StageLevel].completes) begin
        done[StageLevel].level = op[StageLevel].target;
      end
    end else if (op[StageLevel].accept) begin
      if (recovery[op[StageLevel].slot] && op[StageLevel].step_over) begin
        done[StageLevel].level = level_t'(op[StageLevel].level_up);
      end else if (recovery[op[StageLevel].slot] && op[StageLevel].step_under) begin
        done[StageLevel].level = level_t'(op[StageLevel].level_down);
      end else begin
        done[StageLevel].level = op[StageLevel].target;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      op <= '0;
    end else begin
      op[StageRead] <= new_op;
      for (int stage = StageRead + 1; stage <= NumOpStages; stage++) begin
        op[stage] <= done[stage-1];
      end
    end
  end

  // Window state
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count <= '0;
      window_addr  <= '0;
      window_sum   <= '0;
      window_block <= '0;
    end else if (op[StageWindow].valid) begin
      if (op[StageWindow].accept) begin
        window_block[op[StageWindow].slot][op[StageWindow].write_addr] <= op[StageWindow].sum;
        window_addr[op[StageWindow].slot] <= op[StageWindow].write_addr + 1'b1;
        window_count[op[StageWindow].slot] <= (op[StageWindow].count == WindowFull) ?
            WindowFull : op[StageWindow].count + 1'b1;
        window_sum[op[StageWindow].slot] <= done[StageWindow].window_sum;
      end else if (op[StageWindow].clear) begin
        window_addr[op[StageWindow].slot]  <= '0;
        window_count[op[StageWindow].slot] <= '0;
        window_sum[op[StageWindow].slot]   <= '0;
      end
    end
  end

  // Level and recovery
  logic recovery_done;

  assign recovery_done = op[StageLevel].accept && (op[StageLevel].filling ?
      op[StageLevel].completes : !(recovery[op[StageLevel].slot] &&
      (op[StageLevel].step_over || op[StageLevel].step_under)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level    <= '0;
      recovery <= '0;
    end else if (op[StageLevel].valid) begin
      level[op[StageLevel].slot] <= done[StageLevel].level;
      if (op[StageLevel].holdoff_end) begin
        recovery[op[StageLevel].slot] <= 1'b1;
      end else if (recovery_done) begin
        recovery[op[StageLevel].slot] <= 1'b0;
      end
    end
  end

  // Rounded level and settling, the state that block starts pick up. Until the latest
  // decision may be used, block starts get the state from before it (prior), which
  // always may be, because decided blocks lie at least 2^B periods apart. A clear
  // unsettles both at once.
  stamp_t round_wait;

  assign round_wait = op[StageRound].ready_at - (cycle_count + 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_rounded <= '0;
      settled_state <= '0;
      level_prior   <= '0;
      settled_prior <= '0;
      wait_left     <= '0;
    end else begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (wait_left[slot] != '0) begin
          wait_left[slot] <= wait_left[slot] - 1'b1;
        end
      end
      if (op[StageRound].valid) begin
        level_rounded[op[StageRound].slot] <= sample_t'((StepWidth'(op[StageRound].level) +
                                                     StepWidth'(8)) >>> BASELINE_FRAC);
        if (op[StageRound].clear) begin
          settled_state[op[StageRound].slot] <= 1'b0;
        end else if (op[StageRound].completes) begin
          settled_state[op[StageRound].slot] <= 1'b1;
        end
        if (op[StageRound].decide) begin
          level_prior[op[StageRound].slot] <= level_rounded[op[StageRound].slot];
          wait_left[op[StageRound].slot]   <= round_wait[StampWidth-1] ? '0 : round_wait;
        end
        if (op[StageRound].clear) begin
          settled_prior[op[StageRound].slot] <= 1'b0;
        end else if (op[StageRound].decide) begin
          settled_prior[op[StageRound].slot] <= settled_state[op[StageRound].slot];
        end
      end
    end
  end

  // A channel with a window clear still to come reads as unsettled at block starts
  logic [NUM_SLOTS-1:0] clear_busy;

  always_comb begin
    clear_busy = clear_pending;
    for (int stage = StageRead; stage <= NumOpStages; stage++) begin
      if (op[stage].valid && op[stage].clear) begin
        clear_busy[op[stage].slot] = 1'b1;
      end
    end
  end

  // Level in use, switched at block starts. After a restart it is held until the
  // reacquisition completes, so that blocks decided around the restart never show. A
  // restart counts from the sample at the input in its own cycle.
  logic    restart_now;
  logic    offer_latest;
  sample_t level_offer;
  logic    settled_offer;
  logic    settled_ready;
  logic    level_switch;
  sample_t level_now;
  logic    settled_now;

  assign restart_now = ch_restart[in_slot];
  assign offer_latest = wait_left[in_slot] == '0;
  assign level_offer = offer_latest ? level_rounded[in_slot] : level_prior[in_slot];
  assign settled_offer = offer_latest ? settled_state[in_slot] : settled_prior[in_slot];
  assign settled_ready = settled_offer && !clear_busy[in_slot] && !restart_now;
  assign level_switch = in_first && ((!level_held[in_slot] && !restart_now) || settled_ready);
  assign level_now = level_switch ? level_offer : level_used[in_slot];
  assign settled_now = level_switch ? settled_ready : settled_used[in_slot] && !restart_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      level_used   <= '0;
      settled_used <= '0;
      level_held   <= '0;
    end else begin
      level_used[in_slot]   <= level_now;
      settled_used[in_slot] <= settled_now;
      if (level_switch && settled_ready) begin
        level_held[in_slot] <= 1'b0;
      end
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (ch_restart[slot]) begin
          settled_used[slot] <= 1'b0;
          level_held[slot]   <= 1'b1;
        end
        if (gate.valid && gate.reacquire && gate_slot == SLOT_WIDTH'(slot)) begin
          settled_used[slot] <= 1'b0;
        end
      end
    end
  end

  assign baseline = level_used;

  // Subtraction and clip, on the registered sample
  localparam sample_t SampleMax = {1'b0, {(SAMPLE_WIDTH - 1) {1'b1}}};
  localparam sample_t SampleMin = {1'b1, {(SAMPLE_WIDTH - 1) {1'b0}}};

  sample_t                      held_level;
  logic                         held_settled;
  logic signed [SAMPLE_WIDTH:0] difference;
  sample_t                      clipped;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_level   <= '0;
      held_settled <= 1'b0;
    end else begin
      held_level   <= level_now;
      held_settled <= settled_now;
    end
  end

  assign difference = (SAMPLE_WIDTH + 1)'(staged.x) - (SAMPLE_WIDTH + 1)'(held_level);

  always_comb begin
    if (difference > (SAMPLE_WIDTH + 1)'(SampleMax)) begin
      clipped = SampleMax;
    end else if (difference < (SAMPLE_WIDTH + 1)'(SampleMin)) begin
      clipped = SampleMin;
    end else begin
      clipped = sample_t'(difference);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bl_sample <= '0;
    end else begin
      bl_sample <= '{
          valid: staged.valid,
          slot: staged.slot,
          index: staged.index,
          x: staged.x,
          y: clipped,
          saturated: staged.saturated,
          settled: held_settled,
          acq: staged.acq
      };
    end
  end

  // Assertions
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic awaiting(input block_record_t record);
    return record.live && record.complete;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_assert_slot
    assert property (@(posedge clk) disable iff (!rst_n) window_count[slot] <= WindowFull)
    else $error("lane %0d slot %0d: window holds more than eight blocks", LANE, slot);

    assert property (@(posedge clk) disable iff (!rst_n) !(awaiting(
        records[slot][0]
    ) && awaiting(
        records[slot][1]
    )))
    else $error("lane %0d slot %0d: two blocks wait for their gates", LANE, slot);
  end

  // Early record state against its late form
  /* verilator lint_off UNUSEDSIGNAL */
  block_record_t staged_record;
  /* verilator lint_on UNUSEDSIGNAL */
  index_t        staged_mask;

  assign staged_record = records[staged.slot][current_record[staged.slot]];
  assign staged_mask   = block_mask(staged.shift);

  assert property (@(posedge clk) disable iff (!rst_n) staged.valid |-> in_slot != staged.slot)
  else $error("lane %0d slot %0d: two samples of one channel in a row", LANE, in_slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    staged.current == current_record[staged.slot] &&
    staged.open == (staged_record.live && !staged_record.complete) &&
    staged.awaiting == (staged_record.live && staged_record.complete))
  else $error("lane %0d slot %0d: early record state differs", LANE, staged.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    staged.follows == (staged_record.shift == staged.shift &&
    staged_record.start == (staged.index & ~staged_mask) &&
    last_index[staged.slot] + 1'b1 == staged.index))
  else $error("lane %0d slot %0d: early continuation check differs", LANE, staged.slot);

  assert property (@(posedge clk) disable iff (!rst_n) staged.valid && staged.first |-> !awaiting(
      records[staged.slot][staged_target]
  ))
  else $error("lane %0d slot %0d: block overwritten before its gate came back", LANE, staged.slot);

  assert property (@(posedge clk) disable iff (!rst_n) gate.valid |-> gates_due[gate.slot] != '0)
  else $error("lane %0d slot %0d: gate of a sample that was never summed", LANE, gate.slot);

  assert property (@(posedge clk) disable iff (!rst_n) staged.valid |-> gates_due[staged.slot] != '1)
  else $error("lane %0d slot %0d: too many gates due", LANE, staged.slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    op[StageRound].valid && op[StageRound].decide |-> !round_wait[StampWidth-1])
  else
    $error("lane %0d slot %0d: block decided after its result was due", LANE, op[StageRound].slot);

  assert property (@(posedge clk) disable iff (!rst_n)
    sample.valid |-> in_shift >= shift_t'(MinShift) && in_shift <= shift_t'(MaxShift))
  else $error("lane %0d slot %0d: baseline shift %0d out of range", LANE, in_slot, in_shift);

  assert property (@(posedge clk) disable iff (!rst_n) gate.valid |-> !(&gate_hit))
  else $error("lane %0d: gate matches two blocks", LANE);

  for (genvar distance = 1; distance < NUM_SLOTS; distance++) begin : g_assert_gate_spacing
    assert property (@(posedge clk) disable iff (!rst_n) gate.valid && $past(
        gate.valid, distance
    ) |-> $past(
        gate.slot, distance
    ) != gate.slot)
    else $error("lane %0d: two gates of one channel within a sample period", LANE);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
    sample.valid |-> sample.index == time_code.sample_count[INDEX_WIDTH-1:0])
  else $error("lane %0d: sample index does not follow the time code", LANE);

endmodule
