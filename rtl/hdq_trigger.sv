// Schmitt trigger, dead time and event bookkeeping for the four channels of a lane.
// A sample reads its channel's state from a four-entry register file and its
// settings in the read stage, compares in S0, decides in S1 and writes the state
// back at the end of S2, so every per-channel loop closes in the four cycles of a
// sample period. We also keep the report point and the pile-up windows here,
// because liveness depends on the report point and both share the trigger's counters.
module hdq_trigger
  import hdq_pkg::*;
#(
    parameter int unsigned LANE = 0,
    // Samples from the qualification to the earliest report. Only a proof harness
    // shortens it, to keep its traces short.
    parameter int unsigned PARTNER_REACH = PAIR_REACH
) (
    input logic clk,
    input logic rst_n,

    input hdq_cfg_t                  cfg,
    input logic      [NUM_SLOTS-1:0] ch_restart,
    input logic      [NUM_SLOTS-1:0] force_apply,
    input hdq_time_t                 time_code,

    input  hdq_shaped_t    shaped,
    output hdq_gate_t      gate,
    output hdq_trig_t      trig,
    output hdq_ch_status_t status
);

  localparam int unsigned AGE_WIDTH = 16;
  localparam int unsigned RUN_WIDTH = 8;
  localparam int unsigned CROSS_WIDTH = 10;
  localparam int unsigned WINDOW_WIDTH = 11;
  localparam int unsigned HOLD_WIDTH = 2;

  typedef logic [AGE_WIDTH-1:0] age_t;
  typedef logic [CROSS_WIDTH-1:0] cross_t;
  typedef logic [RUN_WIDTH-1:0] run_t;
  typedef logic [HOLD_WIDTH-1:0] hold_t;

  // Ages saturate at all ones, which also stands for "long ago"
  localparam age_t AGE_NONE = '1;
  localparam cross_t CROSS_NONE = '1;

  // Samples of a channel that lie between the trigger and the front end: a restart
  // taken at r reaches the front end at r + 3, a forced close at c empties the baseline
  // window for c + 4
  localparam hold_t RESTART_IN_FLIGHT = hold_t'(3);

  // Channel state
  typedef struct packed {
    logic   open;
    run_t   run;
    logic   candidate_live;
    logic   is_event;
    logic   open_saturated;
    logic   fall_saturated;
    age_t   open_age;
    logic   pending;
    logic   event_closed;
    logic   event_forced;
    logic   event_saturated;
    age_t   duration;
    age_t   event_age;
    logic   prior_pileup;
    logic   post_pileup;
    age_t   holdoff_left;
    age_t   guard_left;
    logic   armed;
    cross_t since_cross;
    logic   restarting;
    hold_t  restart_hold;
  } chan_state_t;

  localparam chan_state_t STATE_RESET = '{
      open: 1'b0,
      run: '0,
      candidate_live: 1'b0,
      is_event: 1'b0,
      open_saturated: 1'b0,
      fall_saturated: 1'b0,
      open_age: AGE_NONE,
      pending: 1'b0,
      event_closed: 1'b0,
      event_forced: 1'b0,
      event_saturated: 1'b0,
      duration: '0,
      event_age: AGE_NONE,
      prior_pileup: 1'b0,
      post_pileup: 1'b0,
      holdoff_left: '0,
      guard_left: '0,
      armed: 1'b1,
      since_cross: CROSS_NONE,
      restarting: 1'b0,
      restart_hold: '0
  };

  // Settings the trigger reads
  typedef struct packed {
    logic signed [SAMPLE_WIDTH-1:0] thr_lo;
    logic signed [SAMPLE_WIDTH-1:0] thr_hi;
    logic [RISE_WIDTH-1:0]          rise;
    logic [FLAT_WIDTH-1:0]          flat;
    run_t                           rise_qual;
    run_t                           fall_qual;
    age_t                           normal_deadtime;
    age_t                           sat_holdoff;
    age_t                           max_duration;
    logic [PEAK_DELAY_WIDTH-1:0]    peak_delay;
    logic [PILEUP_GUARD_WIDTH-1:0]  pileup_guard;
    logic [VETO_WINDOW_WIDTH-1:0]   veto_window;
    logic [CFD_WINDOW_WIDTH-1:0]    cfd_window;
  } trig_cfg_t;

  // Read stage to S0
  typedef struct packed {
    logic                           valid;
    logic [SLOT_WIDTH-1:0]          slot;
    logic [INDEX_WIDTH-1:0]         index;
    logic signed [SAMPLE_WIDTH-1:0] fast;
    logic signed [TRAP_WIDTH-1:0]   trap;
    logic                           saturated;
    logic                           settled;
    logic                           acquiring;
    logic                           restart;
    logic                           force_close;
    logic [EVENT_TIME_WIDTH-1:0]    count;
    logic [INDEX_WIDTH-1:0]         lag;
    trig_cfg_t                      cfg;
    chan_state_t                    state;
  } read_t;

  // S0 to S1
  typedef struct packed {
    logic                         valid;
    logic [SLOT_WIDTH-1:0]        slot;
    logic [INDEX_WIDTH-1:0]       index;
    logic signed [TRAP_WIDTH-1:0] trap;
    logic                         saturated;
    logic                         settled;
    logic                         acquiring;
    logic                         restart;
    logic                         force_close;
    logic                         above;
    logic                         below;
    logic                         rise_hit;
    logic                         fall_hit;
    run_t                         run_next;
    logic                         past_max;
    logic                         holdoff_block;
    logic                         in_deadtime;
    age_t                         record_age;
    logic                         peak_hit;
    logic [WINDOW_WIDTH-1:0]      window_end;
    cross_t                       prior_reach;
    logic [WINDOW_WIDTH-1:0]      veto_reach;
    logic [WINDOW_WIDTH-1:0]      pair_reach;
    logic [WINDOW_WIDTH-1:0]      cfd_reach;
    age_t                         forced_tail;
    logic signed [AGE_WIDTH:0]    fall_tail;
    age_t                         holdoff_load;
    logic [EVENT_TIME_WIDTH-1:0]  count;
    logic [INDEX_WIDTH-1:0]       lag;
    chan_state_t                  state;
  } s1_t;

  // S1 to S2
  typedef struct packed {
    logic                         valid;
    logic [SLOT_WIDTH-1:0]        slot;
    logic signed [TRAP_WIDTH-1:0] trap;
    logic [EVENT_TIME_WIDTH-1:0]  sample_time;
    logic                         saturated;
    logic                         settled;
    logic                         restart;
    logic                         force_close;
    logic                         live;
    logic                         armed_next;
    logic                         crossing;
    logic                         rise_start;
    logic                         rise_more;
    logic                         rise_abort;
    logic                         qualify;
    logic                         new_event;
    logic                         record_start;
    logic                         prior_hit;
    logic                         post_hit;
    logic                         peak;
    logic                         forced_close;
    logic                         fall_start;
    logic                         fall_more;
    logic                         fall_cancel;
    logic                         closing;
    logic                         event_closing;
    logic                         class_saturated;
    age_t                         close_duration;
    logic                         report;
    logic                         report_forced;
    logic                         report_saturated;
    logic                         report_piled;
    age_t                         report_duration;
    run_t                         run_next;
    logic                         guard_reload;
    age_t                         guard_load;
    age_t                         holdoff_load;
    hdq_ch_status_t               status;
    hdq_gate_t                    gate;
    chan_state_t                  state;
  } s2_t;

  function automatic age_t age_step(input age_t age);
    return (age == AGE_NONE) ? age : age + age_t'(1);
  endfunction

  function automatic age_t count_down(input age_t left);
    return (left == '0) ? left : left - age_t'(1);
  endfunction

  chan_state_t                 state_q       [NUM_SLOTS];
  hdq_shaped_t                 in_q;
  logic        [NUM_SLOTS-1:0] restart_req_q;
  logic        [NUM_SLOTS-1:0] force_req_q;
  read_t                       read_d;
  read_t                       read_q;
  s1_t                         s1_d;
  s1_t                         s1_q;
  s2_t                         s2_d;
  s2_t                         s2_q;
  chan_state_t                 s2_next;

  // Input register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_q <= '0;
    end else begin
      in_q <= shaped;
    end
  end

  // Restart and forced apply requests
  //
  // Control raises these in any cycle. We hold them until the slot's next sample
  // is in the read stage, and take a request raised in that very cycle at once,
  // because control switches the slot's settings in the same cycle.
  logic [NUM_SLOTS-1:0] slot_taken;
  logic [NUM_SLOTS-1:0] restart_seen;
  logic [NUM_SLOTS-1:0] force_seen;

  assign slot_taken   = in_q.valid ? NUM_SLOTS'(1) << in_q.slot : '0;
  assign restart_seen = restart_req_q | ch_restart;
  assign force_seen   = force_req_q | force_apply;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_req_q <= '0;
      force_req_q   <= '0;
    end else begin
      restart_req_q <= restart_seen & ~slot_taken;
      force_req_q   <= force_seen & ~slot_taken;
    end
  end

  // Read stage: channel state and settings
  hdq_ch_cfg_t channel_cfg;

  assign channel_cfg = cfg.ch[LANE*NUM_SLOTS+32'(in_q.slot)];

  always_comb begin
    read_d                     = '0;
    read_d.valid               = in_q.valid;
    read_d.slot                = in_q.slot;
    read_d.index               = in_q.index;
    read_d.fast                = in_q.fast;
    read_d.trap                = in_q.trap;
    read_d.saturated           = in_q.saturated;
    read_d.settled             = in_q.settled;
    read_d.acquiring           = in_q.acq && channel_cfg.enable;
    read_d.restart             = restart_seen[in_q.slot] || force_seen[in_q.slot];
    read_d.force_close         = force_seen[in_q.slot];
    read_d.count               = time_code.sample_count[EVENT_TIME_WIDTH-1:0];
    read_d.lag                 = time_code.sample_count[INDEX_WIDTH-1:0] - in_q.index;
    read_d.cfg.thr_lo          = channel_cfg.thr_lo;
    read_d.cfg.thr_hi          = channel_cfg.thr_hi;
    read_d.cfg.rise            = channel_cfg.rise;
    read_d.cfg.flat            = channel_cfg.flat;
    read_d.cfg.rise_qual       = channel_cfg.rise_qual;
    read_d.cfg.fall_qual       = channel_cfg.fall_qual;
    read_d.cfg.normal_deadtime = channel_cfg.normal_deadtime;
    read_d.cfg.sat_holdoff     = channel_cfg.sat_holdoff;
    read_d.cfg.max_duration    = channel_cfg.max_duration;
    read_d.cfg.peak_delay      = channel_cfg.peak_delay;
    read_d.cfg.pileup_guard    = channel_cfg.pileup_guard;
    read_d.cfg.veto_window     = channel_cfg.veto_window;
    read_d.cfg.cfd_window      = channel_cfg.cfd_window;
    read_d.state               = state_q[in_q.slot];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_q <= '0;
    end else begin
      read_q <= read_d;
    end
  end

  // S0: compares
  chan_state_t s0_state;
  trig_cfg_t   s0_cfg;
  age_t        s0_record_age;

  assign s0_state      = read_q.state;
  assign s0_cfg        = read_q.cfg;
  assign s0_record_age = s0_state.pending ? s0_state.event_age : s0_state.open_age;

  // Guard still to run after the last sample of a qualified fall run. It is
  // negative when FALL_QUAL outlasts NORMAL_DEADTIME, and then never loaded.
  logic signed [AGE_WIDTH:0] s0_fall_tail;

  assign s0_fall_tail = {1'b0, s0_cfg.normal_deadtime} - (AGE_WIDTH + 1)'(s0_cfg.fall_qual);

  always_comb begin
    s1_d = '0;
    s1_d.valid = read_q.valid;
    s1_d.slot = read_q.slot;
    s1_d.index = read_q.index;
    s1_d.trap = read_q.trap;
    s1_d.saturated = read_q.saturated;
    s1_d.settled = read_q.settled;
    s1_d.acquiring = read_q.acquiring;
    s1_d.restart = read_q.restart;
    s1_d.force_close = read_q.force_close;
    s1_d.above = read_q.fast > s0_cfg.thr_hi;
    s1_d.below = read_q.fast < s0_cfg.thr_lo;
    s1_d.run_next = s0_state.run + run_t'(1);
    s1_d.rise_hit = s1_d.run_next == s0_cfg.rise_qual;
    s1_d.fall_hit = s1_d.run_next == s0_cfg.fall_qual;
    s1_d.past_max = s0_state.open_age >= s0_cfg.max_duration;
    s1_d.holdoff_block = s0_state.open_age < s0_cfg.sat_holdoff;
    s1_d.in_deadtime = s0_state.event_age < s0_cfg.normal_deadtime;
    s1_d.record_age = s0_record_age;
    s1_d.peak_hit = s0_record_age == AGE_WIDTH'(s0_cfg.peak_delay);
    s1_d.window_end = WINDOW_WIDTH'(s0_cfg.peak_delay) + WINDOW_WIDTH'(s0_cfg.pileup_guard);
    s1_d.prior_reach   = {s0_cfg.rise, 1'b0} + CROSS_WIDTH'(s0_cfg.flat)
                       + CROSS_WIDTH'(s0_cfg.pileup_guard);
    // A CPD open at o + VETO_WINDOW is known only once its rise qualifies
    s1_d.veto_reach = WINDOW_WIDTH'(s0_cfg.veto_window) + WINDOW_WIDTH'(s0_cfg.rise_qual)
                    - WINDOW_WIDTH'(1);
    // The pair partner qualifies by q + 16, and a crossing at o + CFD_WINDOW is
    // interpolated by the sample after it
    s1_d.pair_reach = WINDOW_WIDTH'(s0_cfg.rise_qual) + WINDOW_WIDTH'(PARTNER_REACH - 1);
    s1_d.cfd_reach = WINDOW_WIDTH'(s0_cfg.cfd_window) + WINDOW_WIDTH'(1);
    s1_d.forced_tail = s0_cfg.normal_deadtime - age_t'(1);
    s1_d.fall_tail = s0_fall_tail;
    s1_d.holdoff_load = s0_cfg.sat_holdoff - age_t'(1);
    s1_d.count = read_q.count;
    s1_d.lag = read_q.lag;
    s1_d.state = s0_state;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q <= '0;
    end else begin
      s1_q <= s1_d;
    end
  end

  // S1: decisions
  chan_state_t s1_state;
  logic        s1_closed;
  logic        s1_deadtime;
  logic        s1_in_holdoff;
  logic        s1_armed;
  logic        s1_live;
  logic        s1_idle;
  logic        s1_crossing;
  logic        s1_in_window;
  logic        s1_report_due;
  logic        s1_rise_start;
  logic        s1_rise_more;
  logic        s1_qualify;
  logic        s1_new_event;
  logic        s1_record_start;
  logic        s1_candidate_saturated;
  logic        s1_open_saturated;
  logic        s1_forced_close;
  logic        s1_fall_allowed;
  logic        s1_fall_start;
  logic        s1_fall_more;
  logic        s1_close_normal;
  logic        s1_closing;
  logic        s1_event_closing;
  logic        s1_class_saturated;
  age_t        s1_close_duration;
  logic        s1_post_hit;
  logic        s1_fall_reload;
  logic        s1_forced_reload;

  assign s1_state = s1_q.state;
  assign s1_closed = !s1_state.open;
  assign s1_deadtime = s1_q.in_deadtime || s1_state.pending;
  assign s1_in_holdoff = s1_q.saturated || (s1_state.holdoff_left != '0);
  assign s1_armed = s1_state.armed || s1_q.restart;

  // Liveness and idle
  assign s1_live = !s1_q.force_close && s1_q.acquiring && s1_q.settled && !s1_q.restart
                 && !s1_state.restarting && s1_closed && !s1_deadtime && !s1_in_holdoff;
  assign s1_idle = !s1_q.force_close && s1_closed && !s1_q.above && !s1_deadtime && !s1_in_holdoff;

  // Rising crossings and pile-up windows
  assign s1_crossing = !s1_q.force_close && s1_q.above && s1_armed;
  assign s1_in_window = (s1_q.record_age != '0) && (s1_q.record_age <= AGE_WIDTH'(s1_q.window_end));
  assign s1_report_due = (s1_q.record_age >= AGE_WIDTH'(s1_q.window_end))
                       && (s1_q.record_age >= AGE_WIDTH'(s1_q.veto_reach))
                       && (s1_q.record_age >= AGE_WIDTH'(s1_q.pair_reach))
                       && (s1_q.record_age >= AGE_WIDTH'(s1_q.cfd_reach));

  // Rise run
  assign s1_rise_start = !s1_q.force_close && s1_closed && s1_q.above && (s1_state.run == '0);
  assign s1_rise_more = !s1_q.force_close && s1_closed && s1_q.above && (s1_state.run != '0);
  assign s1_qualify = (s1_rise_start || s1_rise_more) && s1_q.rise_hit;
  assign s1_new_event = s1_qualify && (s1_rise_start ? s1_live : s1_state.candidate_live);
  assign s1_record_start = s1_rise_start && !s1_state.pending;
  assign s1_candidate_saturated = s1_q.saturated || (s1_rise_more && s1_state.open_saturated);

  // Fall run and closes
  assign s1_open_saturated = s1_state.open_saturated || s1_q.saturated;
  assign s1_forced_close = !s1_q.force_close && s1_state.open && s1_state.is_event && s1_q.past_max;
  assign s1_fall_allowed = !(s1_open_saturated && s1_q.holdoff_block);
  assign s1_fall_start = !s1_q.force_close && s1_state.open && !s1_forced_close
                       && (s1_state.run == '0) && s1_q.below && s1_fall_allowed;
  assign s1_fall_more = !s1_q.force_close && s1_state.open && !s1_forced_close
                      && (s1_state.run != '0) && s1_q.below;
  assign s1_close_normal = (s1_fall_start || s1_fall_more) && s1_q.fall_hit;
  assign s1_closing = s1_state.open && (s1_close_normal || s1_forced_close || s1_q.force_close);
  assign s1_event_closing = s1_closing && s1_state.is_event;

  // A close by force takes every sample up to this one, a qualified fall run only
  // those up to its first sample.
  assign s1_class_saturated = (s1_forced_close || s1_q.force_close)
      ? (s1_open_saturated || s1_state.fall_saturated)
      : (s1_state.open_saturated || (s1_fall_start && s1_q.saturated));
  assign s1_close_duration = (s1_forced_close || s1_q.force_close || s1_fall_start)
      ? s1_state.open_age : s1_state.duration;
  assign s1_post_hit = s1_crossing && s1_in_window && !s1_record_start;

  // Undershoot guard of a close. The guards of all closes add up, so a close
  // loads its own only where the one still running ends no later.
  logic signed [AGE_WIDTH:0] s1_guard_running;

  assign s1_guard_running = {1'b0, s1_state.guard_left};
  assign s1_fall_reload = s1_close_normal && (s1_guard_running <= s1_q.fall_tail);
  assign s1_forced_reload = (s1_forced_close || (s1_q.force_close && s1_state.open))
      && (s1_state.guard_left <= s1_q.forced_tail);

  always_comb begin
    s2_d = '0;
    s2_d.valid = s1_q.valid;
    s2_d.slot = s1_q.slot;
    s2_d.trap = s1_q.trap;
    s2_d.sample_time = s1_q.count - EVENT_TIME_WIDTH'(s1_q.lag);
    s2_d.saturated = s1_q.saturated;
    s2_d.settled = s1_q.settled;
    s2_d.restart = s1_q.restart;
    s2_d.force_close = s1_q.force_close;
    s2_d.live = s1_live;
    s2_d.armed_next = s1_q.force_close || s1_q.below || (s1_armed && !s1_crossing);
    s2_d.crossing = s1_crossing;
    s2_d.rise_start = s1_rise_start;
    s2_d.rise_more = s1_rise_more;
    s2_d.rise_abort = !s1_q.force_close && s1_closed && !s1_q.above && (s1_state.run != '0);
    s2_d.qualify = s1_qualify;
    s2_d.new_event = s1_new_event;
    s2_d.record_start = s1_record_start;
    s2_d.prior_hit = s1_state.since_cross <= s1_q.prior_reach;
    s2_d.post_hit = s1_post_hit;
    s2_d.peak = s1_q.peak_hit && !s1_record_start;
    s2_d.forced_close = s1_forced_close;
    s2_d.fall_start = s1_fall_start;
    s2_d.fall_more = s1_fall_more;
    s2_d.fall_cancel      = !s1_q.force_close && s1_state.open && !s1_forced_close
                          && (s1_state.run != '0) && !s1_q.below;
    s2_d.closing = s1_closing;
    s2_d.event_closing = s1_event_closing;
    s2_d.class_saturated = s1_class_saturated;
    s2_d.close_duration = s1_close_duration;
    s2_d.report           = s1_state.pending && (s1_q.force_close
                          || ((s1_state.event_closed || s1_event_closing) && s1_report_due));
    // A forced apply sends a closed event at once, maybe before its flat top, so it is
    // flagged FORCED too
    s2_d.report_forced    = s1_event_closing ? (s1_forced_close || s1_q.force_close)
                                             : (s1_state.event_forced || s1_q.force_close);
    s2_d.report_saturated = s1_event_closing ? s1_class_saturated : s1_state.event_saturated;
    s2_d.report_piled = s1_state.prior_pileup || s1_state.post_pileup || s1_post_hit;
    s2_d.report_duration = s1_event_closing ? s1_close_duration : s1_state.duration;
    s2_d.run_next = s1_q.run_next;
    s2_d.guard_reload = s1_fall_reload || s1_forced_reload;
    s2_d.guard_load = s1_close_normal ? s1_q.fall_tail[AGE_WIDTH-1:0] : s1_q.forced_tail;
    s2_d.holdoff_load = s1_q.holdoff_load;
    s2_d.state = s1_state;

    // Status and gate leave from the S2 register, so that control can apply a new
    // set before the slot's next sample reaches the read stage
    s2_d.status.valid = s1_q.valid;
    s2_d.status.slot = s1_q.slot;
    s2_d.status.index = s1_q.index;
    // A rise-run sample is not counted live, since a qualified run puts it in dead time
    s2_d.status.live = s1_q.valid && s1_live && !s1_q.above;
    s2_d.status.idle = s1_q.valid && s1_idle;
    s2_d.status.schmitt_open = s1_q.valid && s1_qualify;
    s2_d.status.event_open = s1_q.valid && s1_new_event;
    s2_d.status.event_active = s1_q.valid && (s1_state.pending || s1_new_event);
    s2_d.gate.valid = s1_q.valid;
    s2_d.gate.slot = s1_q.slot;
    s2_d.gate.index = s1_q.index;
    s2_d.gate.gate           = s1_q.valid && (s1_q.force_close || s1_q.saturated || !s1_idle
                             || s1_state.guard_left != '0);
    s2_d.gate.holdoff = s1_q.valid && !s1_q.force_close && s1_in_holdoff;
    s2_d.gate.reacquire = s1_q.valid && (s1_q.force_close || s1_forced_close);

    // Saturation of the event as the pairing stage sees it
    if (s1_new_event) begin
      s2_d.status.event_saturated = s1_q.valid && s1_candidate_saturated;
    end else if (s1_state.pending) begin
      if (s1_event_closing) begin
        s2_d.status.event_saturated = s1_q.valid && s1_class_saturated;
      end else if (s1_state.event_closed) begin
        s2_d.status.event_saturated = s1_q.valid && s1_state.event_saturated;
      end else begin
        s2_d.status.event_saturated = s1_q.valid && (s1_open_saturated || s1_state.fall_saturated);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_q <= '0;
    end else begin
      s2_q <= s2_d;
    end
  end

  // S2: next state
  always_comb begin
    s2_next = s2_q.state;

    // Counters of every sample
    s2_next.since_cross = s2_q.crossing ? cross_t'(1)
        : (s2_q.state.since_cross == CROSS_NONE) ? CROSS_NONE
        : s2_q.state.since_cross + cross_t'(1);
    s2_next.armed = s2_q.armed_next;
    s2_next.holdoff_left = s2_q.saturated ? s2_q.holdoff_load : count_down(s2_q.state.holdoff_left);
    s2_next.open_age = s2_q.rise_start ? age_t'(1) : age_step(s2_q.state.open_age);
    s2_next.event_age = s2_q.new_event ? s2_next.open_age : age_step(s2_q.state.event_age);

    // The guard covers the close sample c and the NORMAL_DEADTIME - 1 samples
    // after it. A fall run closes FALL_QUAL - 1 samples after c, so it loads
    // only what is left then, and the samples before are gated as not idle.
    if (s2_q.guard_reload) begin
      s2_next.guard_left = s2_q.guard_load;
    end else begin
      s2_next.guard_left = count_down(s2_q.state.guard_left);
    end

    // After a restart or reacquisition the samples already in flight still carry the
    // front end's settled flag from before, which may be that of an earlier restart
    // about to settle. We hold restarting over those samples, then wait for settled to
    // drop, and liveness needs settled anyway, so it resumes when settled comes back.
    if (s2_q.restart || s2_q.forced_close) begin
      s2_next.restarting   = 1'b1;
      s2_next.restart_hold = RESTART_IN_FLIGHT;
    end else if (s2_q.state.restart_hold != '0) begin
      s2_next.restart_hold = s2_q.state.restart_hold - hold_t'(1);
    end else if (!s2_q.settled) begin
      s2_next.restarting = 1'b0;
    end

    // Rise run
    if (s2_q.rise_start) begin
      s2_next.run            = run_t'(1);
      s2_next.candidate_live = s2_q.live;
      s2_next.open_saturated = s2_q.saturated;
      s2_next.fall_saturated = 1'b0;
    end else if (s2_q.rise_more) begin
      s2_next.run            = s2_q.run_next;
      s2_next.open_saturated = s2_q.state.open_saturated || s2_q.saturated;
    end else if (s2_q.rise_abort) begin
      s2_next.run = '0;
    end
    if (s2_q.qualify) begin
      s2_next.open     = 1'b1;
      s2_next.run      = '0;
      s2_next.is_event = s2_q.new_event;
    end

    // Fall run
    if (s2_q.fall_start) begin
      s2_next.run            = run_t'(1);
      s2_next.open_saturated = s2_q.state.open_saturated || s2_q.saturated;
      if (s2_q.state.is_event) begin
        s2_next.duration = s2_q.state.open_age;
      end
    end else if (s2_q.fall_more) begin
      s2_next.run            = s2_q.run_next;
      s2_next.fall_saturated = s2_q.state.fall_saturated || s2_q.saturated;
    end else if (s2_q.fall_cancel) begin
      s2_next.run = '0;
      s2_next.open_saturated = s2_q.state.open_saturated || s2_q.state.fall_saturated
                             || s2_q.saturated;
      s2_next.fall_saturated = 1'b0;
    end else if (s2_q.state.open) begin
      s2_next.open_saturated = s2_q.state.open_saturated || s2_q.saturated;
    end
    if (s2_q.closing) begin
      s2_next.open           = 1'b0;
      s2_next.run            = '0;
      s2_next.is_event       = 1'b0;
      s2_next.open_saturated = 1'b0;
      s2_next.fall_saturated = 1'b0;
    end

    // Event awaiting its report
    if (s2_q.new_event) begin
      s2_next.pending         = 1'b1;
      s2_next.event_closed    = 1'b0;
      s2_next.event_forced    = 1'b0;
      s2_next.event_saturated = 1'b0;
    end
    if (s2_q.event_closing) begin
      s2_next.event_closed    = 1'b1;
      s2_next.event_forced    = s2_q.forced_close || s2_q.force_close;
      s2_next.event_saturated = s2_q.class_saturated;
      s2_next.duration        = s2_q.close_duration;
    end
    if (s2_q.report) begin
      s2_next.pending = 1'b0;
    end

    // Pile-up of the record
    if (s2_q.record_start) begin
      s2_next.prior_pileup = s2_q.prior_hit;
      s2_next.post_pileup  = 1'b0;
    end else if (s2_q.post_hit) begin
      s2_next.post_pileup = 1'b1;
    end

    // Forced apply ends everything but the crossing history and the guard
    if (s2_q.force_close) begin
      s2_next.open            = 1'b0;
      s2_next.run             = '0;
      s2_next.candidate_live  = 1'b0;
      s2_next.is_event        = 1'b0;
      s2_next.open_saturated  = 1'b0;
      s2_next.fall_saturated  = 1'b0;
      s2_next.pending         = 1'b0;
      s2_next.event_closed    = 1'b0;
      s2_next.event_forced    = 1'b0;
      s2_next.event_saturated = 1'b0;
      s2_next.event_age       = AGE_NONE;
      s2_next.holdoff_left    = '0;
      s2_next.prior_pileup    = 1'b0;
      s2_next.post_pileup     = 1'b0;
    end
  end

  // State write-back, in the cycle before the slot's next sample reads it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        state_q[slot] <= STATE_RESET;
      end
    end else if (s2_q.valid) begin
      state_q[s2_q.slot] <= s2_next;
    end
  end

  // Outputs
  assign status = s2_q.status;
  assign gate   = s2_q.gate;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      trig <= '0;
    end else begin
      trig.valid        <= s2_q.valid;
      trig.slot         <= s2_q.slot;
      trig.trap         <= s2_q.trap;
      trig.sample_time  <= s2_q.sample_time;
      trig.record_start <= s2_q.valid && s2_q.record_start;
      trig.event_open   <= s2_q.valid && s2_q.new_event;
      trig.peak         <= s2_q.valid && s2_q.peak;
      trig.report       <= s2_q.valid && s2_q.report;
      trig.report_early <= s2_q.valid && s2_q.report && s2_q.force_close;
      trig.forced_close <= s2_q.report_forced;
      trig.saturated    <= s2_q.report_saturated;
      trig.piled_up     <= s2_q.report_piled;
      trig.duration     <= s2_q.report_duration;
    end
  end

  // Inputs that only other stages of the lane use
  logic unused_inputs;
  assign unused_inputs = ^{
    in_q.fast_sum,
    in_q.fast_shift,
    in_q.restart,
    time_code.locked,
    time_code.phase,
    time_code.sample_start,
    time_code.sample_count[TIME_WIDTH-1:EVENT_TIME_WIDTH],
    cfg,
    channel_cfg
  };

  // Assertions
`ifndef SYNTHESIS
  // A slot must not come back before its state has been written
  property p_slot_spacing;
    @(posedge clk) disable iff (!rst_n)
    in_q.valid |-> !(read_q.valid && read_q.slot == in_q.slot)
      && !(s1_q.valid && s1_q.slot == in_q.slot) && !(s2_q.valid && s2_q.slot == in_q.slot);
  endproperty
  a_slot_spacing :
  assert property (p_slot_spacing)
  else $error("slot %0d returned within four cycles", in_q.slot);

  // One event at most awaits its report, so opens and reports of a slot alternate
  logic [NUM_SLOTS-1:0] awaiting_report;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awaiting_report <= '0;
    end else begin
      if (status.valid && status.event_open) begin
        awaiting_report[status.slot] <= 1'b1;
      end
      if (trig.valid && trig.report) begin
        awaiting_report[trig.slot] <= 1'b0;
      end
    end
  end

  a_one_event_awaiting :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.valid && status.event_open |-> !awaiting_report[status.slot])
  else $error("slot %0d opened an event while another awaits its report", status.slot);

  a_report_of_event :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid && trig.report |-> awaiting_report[trig.slot])
  else $error("slot %0d reported with no event open", trig.slot);

  // Every close guards its own NORMAL_DEADTIME, so the guard runs down one a sample at most
  age_t guard_floor;

  assign guard_floor = count_down(s2_q.state.guard_left);

  a_guard_never_cut :
  assert property (@(posedge clk) disable iff (!rst_n)
    s2_q.valid |-> s2_next.guard_left >= guard_floor)
  else $error("slot %0d: undershoot guard cut short", s2_q.slot);

  // No sample between the trigger and the front end at a restart or forced close is live
  logic [NUM_SLOTS-1:0][HOLD_WIDTH-1:0] since_restart;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      since_restart <= '1;
    end else if (s2_q.valid) begin
      if (s2_q.restart || s2_q.forced_close) begin
        since_restart[s2_q.slot] <= '0;
      end else if (since_restart[s2_q.slot] != '1) begin
        since_restart[s2_q.slot] <= since_restart[s2_q.slot] + 1'b1;
      end
    end
  end

  a_restart_in_flight_not_live :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.live |-> !s2_q.restart && !s2_q.forced_close && since_restart[status.slot] == '1)
  else $error("slot %0d live within a restart's samples in flight", status.slot);

  a_live_not_dead :
  assert property (@(posedge clk) disable iff (!rst_n)
    status.live |-> !gate.holdoff && (!status.event_active || status.event_open));

  // The timing's marks follow the status of the same sample, and an early report is
  // a forced report
  logic event_open_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_open_last <= 1'b0;
    end else begin
      event_open_last <= status.valid && status.event_open;
    end
  end

  a_event_open_mark :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid |-> trig.event_open == event_open_last)
  else $error("slot %0d: event open mark out of step with the status", trig.slot);

  a_early_report_forced :
  assert property (@(posedge clk) disable iff (!rst_n)
    trig.valid && trig.report_early |-> trig.report && trig.forced_close)
  else $error("slot %0d: early report without a forced report", trig.slot);
`endif

endmodule
