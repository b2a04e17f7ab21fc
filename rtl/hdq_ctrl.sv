// APB4 register file, commands, status and interrupt of the block.
// hdq_ctrl_apb registers the APB inputs in the setup phase, this module decodes them in
// the first access cycle, and the answer comes from flops one cycle later, so a register
// access takes one wait state. A COMMIT that changes SNAP_PRESCALE is held before that while
// the snapshot unit works out its prescale count. Counter reads are recognized in the setup
// phase and passed to the rates unit at once. The shadowed settings and the commit live in
// hdq_ctrl_config. IRQ_STATUS and IRQ_MASK live in hdq_ctrl_irq, and that module's scrubber
// visits the three copies of IRQ_MASK with the settings. The snapshot commands go to the unit
// as pulses, and its status comes back as levels for STATUS and pulses for its counters and
// interrupt.
module hdq_ctrl
  import hdq_pkg::*;
#(
    parameter type apb_req_t = hdq_apb_req_t,
    parameter type apb_rsp_t = hdq_apb_rsp_t,
    parameter type cnt_req_t = hdq_cnt_req_t,
    parameter type cnt_rsp_t = hdq_cnt_rsp_t
) (
    input logic clk,
    input logic rst_n,

    input  apb_req_t apb_req,
    output apb_rsp_t apb_rsp,

    input hdq_status_t                           status,
    input hdq_ch_status_t [       NUM_LANES-1:0] lane_status,
    input logic           [      TIME_WIDTH-1:0] time_now,
    input logic           [PPS_PERIOD_WIDTH-1:0] pps_period,
    input hdq_snap_status_t                      snap_status,

    output cnt_req_t cnt_req,
    input  cnt_rsp_t cnt_rsp,

    output hdq_cfg_t                              cfg,
    output hdq_command_t                          command,
    output hdq_snap_cmd_t                         snap_cmd,
    output hdq_snap_prescale_t                    snap_prescale,
    output logic               [NUM_CHANNELS-1:0] ch_restart,
    output logic               [NUM_CHANNELS-1:0] force_apply,
    output logic               [NUM_CHANNELS-1:0] settings_take,
    output logic                                  feed_change,
    output logic                                  irq
);

  localparam int unsigned StrbWidth = APB_DATA_WIDTH / 8;
  localparam int unsigned PatternCountWidth = 16;
  localparam int unsigned CorrectionWidth = 16;
  localparam int unsigned SpecCountWidth = 16;
  localparam int unsigned SnapErrorWidth = 16;
  localparam int unsigned StoppedHoldCycles = 64;
  localparam int unsigned StoppedCountWidth = $clog2(StoppedHoldCycles + 1);
  localparam int unsigned CounterRegionWidth = 2;
  localparam logic [CounterRegionWidth-1:0] CounterRegion = REG_COUNTER_BASE[11:10];
  localparam int unsigned CounterIndexWidth = 4;

  typedef logic [APB_DATA_WIDTH-1:0] word_t;

  // Register layouts
  typedef struct packed {
    logic [22:0]          reserved_high;
    logic                 burst_enable;
    logic [NUM_LANES-1:0] test_pattern;
    logic [2:0]           reserved_low;
    logic                 acq_enable;
  } ctrl_reg_t;

  typedef struct packed {
    logic [25:0] reserved;
    logic        snap_abort;
    logic        snap_force;
    logic        snap_arm;
    logic        time_set;
    logic        flush;
    logic        realign;
  } cmd_reg_t;

  typedef struct packed {
    logic [21:0] reserved;
    logic        snap_sending;
    logic        snap_filling;
    logic        snap_armed;
    logic        spec_busy;
    logic        spec_active;
    logic        commit_busy;
    logic        flush_busy;
    logic        buffer_ready;
    logic        stopped;
    logic        locked;
  } status_reg_t;

  typedef struct packed {
    logic snap_ready;
    logic burst;
    logic spec_double;
    logic spec_single;
    logic spec_overrun;
    logic config_upset;
    logic eng_merged;
    logic commit_forced;
    logic commit_done;
    logic double_error;
    logic single_error;
    logic time_fifo_drop;
    logic pattern_error;
    logic align_error;
  } irq_bits_t;

  // Direct registers
  ctrl_reg_t                                                ctrl_reg;
  irq_bits_t                                                irq_status;
  irq_bits_t                                                irq_mask;
  logic      [  HALF_TIME_WIDTH-1:0]                        time_load_hi;
  logic      [  HALF_TIME_WIDTH-1:0]                        time_load_lo;
  logic      [  HALF_TIME_WIDTH-1:0]                        time_now_hi;
  logic      [        NUM_LANES-1:0][PatternCountWidth-1:0] pattern_errors;
  logic      [  CorrectionWidth-1:0]                        config_corrections;
  logic      [   SpecCountWidth-1:0]                        spec_overruns;
  logic      [   SpecCountWidth-1:0]                        spec_corrected;
  logic      [   SpecCountWidth-1:0]                        spec_uncorrectable;
  logic      [BURST_COUNT_WIDTH-1:0]                        burst_count;
  logic      [    COUNTER_WIDTH-1:0]                        snap_captures;
  logic      [    COUNTER_WIDTH-1:0]                        snap_missed;
  logic      [   SnapErrorWidth-1:0]                        snap_corrected;
  logic      [   SnapErrorWidth-1:0]                        snap_uncorrectable;

  // Access in flight
  logic                                                     access_pwrite;
  logic      [   APB_ADDR_WIDTH-1:0]                        access_addr;
  word_t                                                    access_wdata;
  logic      [        StrbWidth-1:0]                        access_strb;
  logic                                                     decode;

  // Status
  logic      [     NUM_CHANNELS-1:0]                        channel_active;
  logic      [StoppedCountWidth-1:0]                        stopped_count;
  logic                                                     stopped;
  logic      [        NUM_LANES-1:0]                        align_error_seen;

  // Configuration
  logic                                                     lookup_hit;
  word_t                                                    lookup_rdata;
  logic                                                     lookup_legal;
  logic                                                     do_write;
  logic                                                     commit;
  logic      [     NUM_CHANNELS-1:0]                        pending;
  logic                                                     commit_done;
  logic                                                     commit_forced;
  logic                                                     config_corrected;
  logic                                                     scrub_irq_mask;
  logic                                                     irq_mask_corrected;
  logic                                                     burst_received;
  logic                                                     commit_legal;
  logic      [SNAP_PRESCALE_WIDTH-1:0]                      prescale_shadow;
  hdq_snap_status_t                                         snap_seen;

  hdq_ctrl_config u_config (
      .clk               (clk),
      .rst_n             (rst_n),
      .lookup_addr       (access_addr),
      .lookup_wdata      (access_wdata),
      .lookup_strb       (access_strb),
      .lookup_hit        (lookup_hit),
      .lookup_rdata      (lookup_rdata),
      .lookup_legal      (lookup_legal),
      .write_valid       (do_write),
      .write_addr        (access_addr),
      .write_data        (access_wdata),
      .write_strb        (access_strb),
      .commit            (commit),
      .commit_legal      (commit_legal),
      .prescale_shadow   (prescale_shadow),
      .lane_status       (lane_status),
      .cfg               (cfg),
      .pending           (pending),
      .ch_restart        (ch_restart),
      .force_apply       (force_apply),
      .settings_take     (settings_take),
      .feed_change       (feed_change),
      .commit_done       (commit_done),
      .commit_forced     (commit_forced),
      .scrub_irq_mask    (scrub_irq_mask),
      .irq_mask_corrected(irq_mask_corrected),
      .corrected         (config_corrected)
  );

  // Counter reads, known in the setup phase
  logic counter_read;
  logic counter_start;

  assign counter_read = !apb_req.pwrite && apb_req.paddr[1:0] == 2'b00 &&
      ((apb_req.paddr[11:10] == CounterRegion &&
        apb_req.paddr[2+:CounterIndexWidth] < CounterIndexWidth'(COUNTERS_PER_CHANNEL)) ||
       apb_req.paddr == REG_ERROR_COUNTS);

  // Decode in the first access cycle
  logic          [APB_ADDR_WIDTH-1:0] addr;
  logic                               counter_hit;
  hdq_reg_kind_e                      kind;
  word_t                              local_rdata;
  logic                               command_refused;
  cmd_reg_t                           cmd_request;
  status_reg_t                        status_word;

  assign addr = access_addr;
  assign counter_hit = addr[11:10] == CounterRegion &&
      addr[2+:CounterIndexWidth] < CounterIndexWidth'(COUNTERS_PER_CHANNEL);
  assign cmd_request = cmd_reg_t'(access_strb[0] ? access_wdata : '0);

  always_comb begin
    status_word              = '0;
    status_word.locked       = &status.lane_locked;
    status_word.stopped      = stopped;
    status_word.buffer_ready = status.buffer_ready;
    status_word.flush_busy   = status.flush_busy;
    status_word.commit_busy  = pending != '0;
    status_word.spec_active  = status.spec.integrating;
    status_word.spec_busy    = status.spec.readout_busy;
    status_word.snap_armed   = snap_status.armed;
    status_word.snap_filling = snap_status.filling;
    status_word.snap_sending = snap_status.sending;
  end

  always_comb begin
    kind        = KIND_NONE;
    local_rdata = '0;
    if (addr >= REG_PATTERN_ERRORS_BASE &&
        addr < REG_PATTERN_ERRORS_BASE + APB_ADDR_WIDTH'(4 * NUM_LANES)) begin
      kind        = KIND_READ_ONLY;
      local_rdata = word_t'(pattern_errors[addr[2+:$clog2(NUM_LANES)]]);
    end else if (counter_hit) begin
      kind = KIND_COUNTER;
    end else if (lookup_hit) begin
      kind        = KIND_SHADOW;
      local_rdata = lookup_rdata;
    end else begin
      case (addr)
        REG_ID: begin
          kind        = KIND_READ_ONLY;
          local_rdata = ID_VALUE;
        end
        REG_VERSION: begin
          kind        = KIND_READ_ONLY;
          local_rdata = VERSION_VALUE;
        end
        REG_CTRL: begin
          kind        = KIND_READ_WRITE;
          local_rdata = ctrl_reg;
        end
        REG_COMMIT, REG_CMD: kind = KIND_WRITE_ONLY;
        REG_STATUS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = status_word;
        end
        REG_COMMIT_PENDING: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(pending);
        end
        REG_IRQ_STATUS: begin
          kind        = KIND_CLEAR;
          local_rdata = word_t'(irq_status);
        end
        REG_IRQ_MASK: begin
          kind        = KIND_READ_WRITE;
          local_rdata = word_t'(irq_mask);
        end
        REG_TIME_LOAD_HI: begin
          kind        = KIND_READ_WRITE;
          local_rdata = word_t'(time_load_hi);
        end
        REG_TIME_LOAD_LO: begin
          kind        = KIND_READ_WRITE;
          local_rdata = word_t'(time_load_lo);
        end
        REG_TIME_NOW_HI: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(time_now_hi);
        end
        REG_TIME_NOW_LO: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(time_now[HALF_TIME_WIDTH-1:0]);
        end
        REG_PPS_PERIOD: begin
          kind        = KIND_READ_ONLY;
          local_rdata = pps_period;
        end
        REG_ERROR_COUNTS:    kind = KIND_COUNTER;
        REG_CONFIG_CORRECTIONS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(config_corrections);
        end
        REG_SPEC_OVERRUNS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(spec_overruns);
        end
        REG_SPEC_ERRORS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = {spec_uncorrectable, spec_corrected};
        end
        REG_BURST_COUNT: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'(burst_count);
        end
        REG_SNAP_CAPTURES: begin
          kind        = KIND_READ_ONLY;
          local_rdata = snap_captures;
        end
        REG_SNAP_MISSED: begin
          kind        = KIND_READ_ONLY;
          local_rdata = snap_missed;
        end
        REG_SNAP_ERRORS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = {snap_uncorrectable, snap_corrected};
        end
        REG_LANE_STATUS: begin
          kind        = KIND_READ_ONLY;
          local_rdata = word_t'({status.align_error, status.lane_locked});
        end
        default:             kind = KIND_NONE;
      endcase
    end

    if (addr[1:0] != 2'b00) begin
      kind = KIND_NONE;
    end
  end

  // A COMMIT is refused whole when its snapshot settings break the record rules
  assign command_refused = (addr == REG_CMD && cmd_request.time_set && !stopped) ||
      (addr == REG_COMMIT && access_strb[0] && access_wdata[0] && !commit_legal);

  // Hold of a COMMIT that changes SNAP_PRESCALE. We keep it from the access sequence for
  // SNAP_PRESCALE_HOLD_CYCLES from its setup phase while the snapshot unit works out its count
  // under the new prescale. The sequence then takes it in its access phase, so the COMMIT
  // completes as any other access does, only later.
  localparam int unsigned HoldWidth = $clog2(SNAP_PRESCALE_HOLD_CYCLES);

  logic                     hold_start;
  logic     [HoldWidth-1:0] hold_count;
  apb_req_t                 apb_access;

  assign hold_start = apb_req.psel && !apb_req.penable && apb_req.pwrite &&
      apb_req.paddr == REG_COMMIT && apb_req.pstrb[0] && apb_req.pwdata[0] &&
      prescale_shadow != cfg.sys.snap.prescale;

  always_comb begin
    apb_access      = apb_req;
    apb_access.psel = apb_req.psel && !hold_start && hold_count == '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hold_count          <= '0;
      snap_prescale.start <= 1'b0;
      snap_prescale.value <= SNAP_PRESCALE_WIDTH'(1);
    end else begin
      if (hold_start) begin
        hold_count <= HoldWidth'(SNAP_PRESCALE_HOLD_CYCLES - 1);
      end else if (hold_count != '0) begin
        hold_count <= hold_count - 1'b1;
      end
      snap_prescale.start <= hold_start;
      if (hold_start) begin
        snap_prescale.value <= prescale_shadow;
      end
    end
  end

  // Access sequence
  hdq_ctrl_apb #(
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) u_apb (
      .clk           (clk),
      .rst_n         (rst_n),
      .apb_req       (apb_access),
      .apb_rsp       (apb_rsp),
      .access_pwrite (access_pwrite),
      .access_addr   (access_addr),
      .access_wdata  (access_wdata),
      .access_strb   (access_strb),
      .decode        (decode),
      .decode_kind   (kind),
      .decode_legal  (lookup_legal),
      .decode_refused(command_refused),
      .decode_rdata  (local_rdata),
      .deferred_read (counter_read),
      .deferred_start(counter_start),
      .deferred_valid(cnt_rsp.valid),
      .deferred_data (cnt_rsp.data),
      .write         (do_write)
  );

  // The high half of TIME_NOW is held at the read of its low half
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_req.valid <= 1'b0;
      cnt_req.addr  <= '0;
      time_now_hi   <= '0;
    end else begin
      cnt_req.valid <= counter_start;
      if (counter_start) begin
        cnt_req.addr <= apb_req.paddr;
      end
      if (decode && !access_pwrite && addr == REG_TIME_NOW_LO) begin
        time_now_hi <= time_now[TIME_WIDTH-1:HALF_TIME_WIDTH];
      end
    end
  end

  // Writes at the end of the access phase
  cmd_reg_t  cmd_write;
  ctrl_reg_t ctrl_next;
  irq_bits_t irq_set;
  irq_bits_t irq_status_next;
  irq_bits_t irq_mask_next;
  logic      irq_status_write;
  logic      irq_mask_write;

  assign commit = do_write && access_addr == REG_COMMIT && access_strb[0] && access_wdata[0];
  assign cmd_write = cmd_reg_t'((do_write && access_addr == REG_CMD && access_strb[0]) ?
                                    access_wdata : '0);
  assign ctrl_next = (do_write && access_addr == REG_CTRL) ? ctrl_reg_t'(merge_bytes(
      ctrl_reg, access_wdata, access_strb
  )) : ctrl_reg;
  assign irq_status_write = do_write && access_addr == REG_IRQ_STATUS;
  assign irq_mask_write = do_write && access_addr == REG_IRQ_MASK;

  always_comb begin
    irq_set                = '0;
    irq_set.align_error    = (status.align_error & ~align_error_seen) != '0;
    irq_set.pattern_error  = status.pattern_error != '0;
    irq_set.time_fifo_drop = status.time_fifo_drops != '0;
    irq_set.single_error   = status.single_errors != '0;
    irq_set.double_error   = status.double_error;
    irq_set.commit_done    = commit_done;
    irq_set.commit_forced  = commit_forced;
    irq_set.eng_merged     = status.eng_merged;
    irq_set.config_upset   = config_corrected;
    irq_set.spec_overrun   = status.spec.overrun;
    irq_set.spec_single    = status.spec.corrected != '0;
    irq_set.spec_double    = status.spec.uncorrectable != '0;
    irq_set.burst          = burst_received;
    irq_set.snap_ready     = snap_seen.ready;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_reg         <= '0;
      time_load_hi     <= '0;
      time_load_lo     <= '0;
      align_error_seen <= '0;
    end else begin
      ctrl_reg <= '{
          burst_enable: ctrl_next.burst_enable,
          test_pattern: ctrl_next.test_pattern,
          acq_enable: ctrl_next.acq_enable,
          default: '0
      };

      align_error_seen <= status.align_error;

      if (do_write && access_addr == REG_TIME_LOAD_HI) begin
        time_load_hi <=
            HALF_TIME_WIDTH'(merge_bytes(word_t'(time_load_hi), access_wdata, access_strb));
      end
      if (do_write && access_addr == REG_TIME_LOAD_LO) begin
        time_load_lo <=
            HALF_TIME_WIDTH'(merge_bytes(word_t'(time_load_lo), access_wdata, access_strb));
      end
    end
  end

  // IRQ_STATUS and IRQ_MASK
  hdq_ctrl_irq #(
      .WIDTH($bits(irq_bits_t))
  ) u_irq (
      .clk           (clk),
      .rst_n         (rst_n),
      .status_write  (irq_status_write),
      .mask_write    (irq_mask_write),
      .write_data    (access_wdata),
      .write_strb    (access_strb),
      .set           (irq_set),
      .mask_scrub    (scrub_irq_mask),
      .status        (irq_status),
      .status_next   (irq_status_next),
      .mask          (irq_mask),
      .mask_next     (irq_mask_next),
      .mask_corrected(irq_mask_corrected)
  );

  // Interrupt, a cycle behind IRQ_STATUS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= (irq_status & irq_mask) != '0;
    end
  end

  // Commands
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      command.realign        <= 1'b0;
      command.flush          <= 1'b0;
      command.time_set       <= 1'b0;
      snap_cmd.arm           <= 1'b0;
      snap_cmd.force_record  <= 1'b0;
      snap_cmd.abort_record  <= 1'b0;
    end else begin
      command.realign        <= cmd_write.realign;
      command.flush          <= cmd_write.flush;
      command.time_set       <= cmd_write.time_set;
      snap_cmd.arm           <= cmd_write.snap_arm;
      snap_cmd.force_record  <= cmd_write.snap_force;
      snap_cmd.abort_record  <= cmd_write.snap_abort;
    end
  end

  assign command.acq_enable   = ctrl_reg.acq_enable;
  assign command.test_pattern = ctrl_reg.test_pattern;
  assign command.burst_enable = ctrl_reg.burst_enable;
  assign command.time_load    = {time_load_hi, time_load_lo};

  // Test-pattern mismatches, cleared when the lane's pattern mode is switched on
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pattern_errors <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (ctrl_next.test_pattern[lane] && !ctrl_reg.test_pattern[lane]) begin
          pattern_errors[lane] <= '0;
        end else if (status.pattern_error[lane] && pattern_errors[lane] != '1) begin
          pattern_errors[lane] <= pattern_errors[lane] + 1'b1;
        end
      end
    end
  end

  // Configuration words corrected by the scrubber
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      config_corrections <= '0;
    end else if (config_corrected && config_corrections != '1) begin
      config_corrections <= config_corrections + 1'b1;
    end
  end

  // Spectrum overruns and bank errors
  //
  // The spectra unit's counts are registered first, so each saturating add has a cycle
  // of its own.
  logic                              spec_overrun_q;
  logic [SPEC_ERROR_COUNT_WIDTH-1:0] spec_corrected_q;
  logic [SPEC_ERROR_COUNT_WIDTH-1:0] spec_uncorrectable_q;

  typedef saturating#(SpecCountWidth, SPEC_ERROR_COUNT_WIDTH) spec_counter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spec_overrun_q       <= 1'b0;
      spec_corrected_q     <= '0;
      spec_uncorrectable_q <= '0;
      spec_overruns        <= '0;
      spec_corrected       <= '0;
      spec_uncorrectable   <= '0;
    end else begin
      spec_overrun_q <= status.spec.overrun;
      spec_corrected_q <= status.spec.corrected;
      spec_uncorrectable_q <= status.spec.uncorrectable;
      spec_overruns <= spec_counter::add(spec_overruns, SPEC_ERROR_COUNT_WIDTH'(spec_overrun_q));
      spec_corrected <= spec_counter::add(spec_corrected, spec_corrected_q);
      spec_uncorrectable <= spec_counter::add(spec_uncorrectable, spec_uncorrectable_q);
    end
  end

  // Burst triggers, counted whatever BURST_EN
  //
  // The trigger port is registered first, so the count and the interrupt see a flop.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_received <= 1'b0;
      burst_count    <= '0;
    end else begin
      burst_received <= status.burst_trigger;
      if (burst_received && burst_count != '1) begin
        burst_count <= burst_count + 1'b1;
      end
    end
  end

  // Snapshot counts
  //
  // The unit's status is registered first, as the spectrum counts are, so each add and the
  // interrupt have a cycle of their own.
  function automatic logic [SnapErrorWidth-1:0] saturating_step(
      input logic [SnapErrorWidth-1:0] count, input logic step);
    return (step && count != '1) ? count + 1'b1 : count;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snap_seen          <= '0;
      snap_captures      <= '0;
      snap_missed        <= '0;
      snap_corrected     <= '0;
      snap_uncorrectable <= '0;
    end else begin
      snap_seen          <= snap_status;
      snap_captures      <= snap_captures + COUNTER_WIDTH'(snap_seen.captured);
      snap_missed        <= snap_missed + COUNTER_WIDTH'(snap_seen.missed);
      snap_corrected     <= saturating_step(snap_corrected, snap_seen.corrected);
      snap_uncorrectable <= saturating_step(snap_uncorrectable, snap_seen.uncorrectable);
    end
  end

  // Stopped: the conditions held in each of the last 64 cycles
  logic stopped_now;

  assign stopped_now = !ctrl_reg.acq_enable && channel_active == '0 && status.pipeline_empty;
  assign stopped = stopped_count == StoppedCountWidth'(StoppedHoldCycles);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      channel_active <= '0;
      stopped_count  <= '0;
    end else begin
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (lane_status[channel/NUM_SLOTS].valid &&
            lane_status[channel/NUM_SLOTS].slot == SLOT_WIDTH'(channel % NUM_SLOTS)) begin
          channel_active[channel] <= lane_status[channel/NUM_SLOTS].event_active;
        end
      end
      if (!stopped_now) begin
        stopped_count <= '0;
      end else if (!stopped) begin
        stopped_count <= stopped_count + 1'b1;
      end
    end
  end

  logic unused_bits;
  assign unused_bits = ^{
    cmd_request.reserved,
    cmd_request.flush,
    cmd_request.realign,
    cmd_request.snap_arm,
    cmd_request.snap_force,
    cmd_request.snap_abort,
    cmd_write.reserved,
    ctrl_next.reserved_high,
    ctrl_next.reserved_low,
    irq_status_next,
    irq_mask_next,
    snap_seen.armed,
    snap_seen.filling,
    snap_seen.sending
  };

`ifndef SYNTHESIS
  a_counter_answered :
  assert property (@(posedge clk) disable iff (!rst_n) cnt_req.valid |-> ##[1:3] cnt_rsp.valid)
  else $error("hdq_ctrl: counter read answered late or not at all");

  a_counter_read_in_setup :
  assert property (@(posedge clk) disable iff (!rst_n)
      decode |-> access_pwrite || kind != KIND_COUNTER)
  else $error("hdq_ctrl: counter read missed in the setup phase");

  a_time_set_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) command.time_set |-> $past(
      stopped, 2
  ) && !$past(
      ctrl_reg.acq_enable
  ))
  else $error("hdq_ctrl: TIME_SET while not stopped");

  // A reset of one cycle leaves the count of the cycle before it in $past, so these checks
  // take the sampled rst_n as well
  a_spec_counts_saturate :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |-> spec_overruns >= $past(
      spec_overruns
  ) && spec_corrected >= $past(
      spec_corrected
  ) && spec_uncorrectable >= $past(
      spec_uncorrectable
  ))
  else $error("hdq_ctrl: a spectrum count went down or wrapped");

  a_burst_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && $changed(
      burst_count
  ) |-> $past(
      burst_received && burst_count != '1
  ))
  else $error("hdq_ctrl: BURST_COUNT moved without a trigger, or past its top");

  a_burst_count_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      burst_received && burst_count != '1 |=> burst_count == $past(
      burst_count
  ) + 1'b1)
  else $error("hdq_ctrl: burst trigger not counted");

  a_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      command.flush || command.realign || command.time_set |=>
      !command.flush && !command.realign && !command.time_set)
  else $error("hdq_ctrl: command longer than one cycle");

  // The COMMIT's answer comes after its hold and the usual wait state
  a_prescale_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_start |=> !apb_rsp.pready [* SNAP_PRESCALE_HOLD_CYCLES + 1] ##1 apb_rsp.pready)
  else $error("hdq_ctrl: COMMIT that changes SNAP_PRESCALE not answered after its hold");

  a_snap_command_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) snap_cmd != '0 |=> snap_cmd == '0)
  else $error("hdq_ctrl: snapshot command longer than one cycle");

  a_snap_errors_saturate :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n |-> snap_corrected >= $past(snap_corrected) &&
      snap_uncorrectable >= $past(snap_uncorrectable))
  else $error("hdq_ctrl: a snapshot error count went down or wrapped");
`endif

endmodule
