// Shared definitions of the Hawkesbury-DAQ pulse processor
package hdq_pkg;

  // Geometry
  localparam int unsigned NUM_LANES = 4;
  localparam int unsigned NUM_SLOTS = 4;
  localparam int unsigned NUM_CHANNELS = NUM_LANES * NUM_SLOTS;
  localparam int unsigned CHANNEL_WIDTH = $clog2(NUM_CHANNELS);
  localparam int unsigned SLOT_WIDTH = $clog2(NUM_SLOTS);
  localparam int unsigned LANE_WIDTH = CHANNEL_WIDTH - SLOT_WIDTH;
  localparam int unsigned NUM_PAIRS = 8;

  // Sample and filter widths
  localparam int unsigned ADC_WIDTH = 14;
  localparam int unsigned SAMPLE_WIDTH = 16;
  localparam int unsigned TRIM_WIDTH = 14;
  localparam int unsigned DIFF_WIDTH = 18;
  localparam int unsigned TRAP_WIDTH = 40;
  localparam int unsigned PZ_M_WIDTH = 16;
  localparam int unsigned PZ_SHIFT_WIDTH = 4;
  localparam int unsigned RISE_WIDTH = 8;
  localparam int unsigned FLAT_WIDTH = 8;
  localparam int unsigned MAX_RISE = 128;
  localparam int unsigned MAX_FLAT = 128;
  localparam int unsigned BASELINE_FRAC = 4;
  localparam int unsigned BASELINE_WIDTH = SAMPLE_WIDTH + BASELINE_FRAC;
  localparam int unsigned BASELINE_BLOCKS = 8;
  localparam int unsigned ENERGY_WIDTH = 16;
  localparam int unsigned FRACTION_WIDTH = 4;

  // Channel setting fields
  localparam int unsigned FAST_SHIFT_WIDTH = 2;
  // Moving sum G of the fast filter before its shift, up to 2^3 samples
  localparam int unsigned FAST_SUM_WIDTH = SAMPLE_WIDTH + 2 ** FAST_SHIFT_WIDTH - 1;
  localparam int unsigned BASELINE_SHIFT_WIDTH = 3;
  localparam int unsigned SLEW_WIDTH = 16;
  localparam int unsigned QUAL_WIDTH = 8;
  localparam int unsigned DURATION_WIDTH = 16;
  localparam int unsigned PEAK_DELAY_WIDTH = 10;
  localparam int unsigned PILEUP_GUARD_WIDTH = 8;
  localparam int unsigned ENERGY_SHIFT_WIDTH = 5;
  localparam int unsigned CFD_DELAY_WIDTH = 4;
  localparam int unsigned CFD_FRACTION_WIDTH = 3;
  localparam int unsigned CFD_WINDOW_WIDTH = 8;
  localparam int unsigned CFD_ARM_WIDTH = 16;
  localparam int unsigned VETO_WINDOW_WIDTH = 10;

  // System setting fields
  localparam int unsigned PAIR_WINDOW_WIDTH = 8;
  localparam int unsigned PAIR_WINDOW_MAX = 15;
  localparam int unsigned BUDGET_WIDTH = 16;
  localparam int unsigned RESERVE_WIDTH = 9;
  localparam int unsigned SHARE_WIDTH = 12;
  localparam int unsigned RAMP_WIDTH = 4;
  localparam int unsigned LFSR_WIDTH = 16;
  localparam int unsigned ENG_PERIOD_WIDTH = 10;

  // Energy spectra: per channel 512 bins of 32-bit counts with SECDED, one bank word a bin.
  // Bin 0 is the underflow, bins 1 to 508 the NORMAL energies, then overflow, ULTRAWIDE and
  // SATURATED.
  localparam int unsigned SPEC_BINS = 512;
  localparam int unsigned SPEC_COUNT_WIDTH = 32;
  localparam int unsigned SPEC_CODE_WIDTH = 39;
  localparam int unsigned SPEC_BANKS = 2;
  localparam int unsigned SPEC_OFFSET_WIDTH = 16;
  localparam int unsigned SPEC_SHIFT_WIDTH = 4;
  // Header, two start words, length, live samples, the bins and the status word
  localparam int unsigned SPEC_HEAD_WORDS = 4;
  localparam int unsigned SPEC_PACKET_WORDS = 1 + SPEC_HEAD_WORDS + SPEC_BINS;
  localparam int unsigned SPEC_SEQUENCE_WIDTH = 16;
  localparam int unsigned SPEC_BURST_MIN = SPEC_PACKET_WORDS;
  // Words corrected or found uncorrectable in one cycle: four accumulate ports and the readout
  localparam int unsigned SPEC_ERROR_COUNT_WIDTH = 3;

  // Time code
  localparam int unsigned INDEX_WIDTH = 8;
  localparam int unsigned HALF_TIME_WIDTH = 24;
  localparam int unsigned TIME_WIDTH = 2 * HALF_TIME_WIDTH;
  localparam int unsigned STIME_LSB_WIDTH = 4;
  localparam int unsigned CYCLES_PER_SAMPLE = 4;
  localparam int unsigned CYCLES_PER_WINDOW = 4500;
  localparam int unsigned SAMPLES_PER_MS = 112_500;
  localparam int unsigned EVENT_TIME_WIDTH = STIME_LSB_WIDTH + HALF_TIME_WIDTH;
  localparam int unsigned PPS_PERIOD_WIDTH = 32;
  localparam int unsigned UTC_WIDTH = 32;

  // Event payload
  localparam int unsigned COMPRESSED_WIDTH = 7;
  localparam int unsigned DURATION_FIELD_WIDTH = 10;
  localparam int unsigned DURATION_UNIT_SHIFT = 4;
  localparam int unsigned PAYLOAD_WIDTH = COMPRESSED_WIDTH + DURATION_FIELD_WIDTH;
  localparam int unsigned INSTANCE_ID_WIDTH = 2;

  // Event buffer
  localparam int unsigned BUFFER_ENTRIES = 4096;
  localparam int unsigned BUFFER_ADDR_WIDTH = $clog2(BUFFER_ENTRIES);
  localparam int unsigned COUNT_WIDTH = BUFFER_ADDR_WIDTH + 1;
  localparam int unsigned EVENT_WIDTH = 64;
  // Event packet words, all paid from the event budget before the first is presented
  localparam int unsigned EVENT_PACKET_WORDS = EVENT_WIDTH / 32;
  localparam int unsigned ECC_WIDTH = 8;
  localparam int unsigned TIME_FIFO_DEPTH = 32;
  // Words of a PPS, UTC or burst packet, where a carry packet is its header alone
  localparam int unsigned TIME_PACKET_WORDS = 3;
  // Time packets dropped in one cycle: carry, PPS, UTC and burst
  localparam int unsigned TIME_DROP_WIDTH = 3;
  // Corrected words in one cycle: data and link of a dequeue, or a free word
  localparam int unsigned SINGLE_ERROR_WIDTH = 2;
  // Cycles a report waits in the veto stage for its verdict
  localparam int unsigned VETO_REPORT_DELAY = 8;
  // Cycles from the trigger's report strobe to the lane's report
  localparam int unsigned PULSE_LATENCY = 4;
  // Cycles from a lane's status of a sample to the report of that report point, one
  // more for the trigger's output register
  localparam int unsigned STATUS_TO_REPORT = PULSE_LATENCY + 1;
  // Samples from an event's qualification to its earliest report, so that a pair
  // partner (PAIR_WINDOW at most 15) has qualified first
  localparam int unsigned PAIR_REACH = 16;

  // Burst trigger feed and trigger, shared with the burst trigger block
  localparam int unsigned NUM_INSTANCES = 4;
  localparam int unsigned INSTANCE_WIDTH = $clog2(NUM_INSTANCES);
  localparam int unsigned SPEC_BIN_WIDTH = $clog2(SPEC_BINS);
  localparam int unsigned BURST_LEVELS = 10;
  localparam int unsigned BURST_LEVEL_WIDTH = 4;
  localparam int unsigned BURST_RANGES = 4;
  localparam int unsigned BURST_RANGE_WIDTH = $clog2(BURST_RANGES);
  localparam int unsigned BURST_NUMBER_WIDTH = 8;
  localparam int unsigned BURST_COUNT_WIDTH = 16;
  // Cycles from an admission cycle to the report's feed entry at the port
  localparam int unsigned BURST_FEED_LATENCY = 2;

  // Waveform snapshots: four capture channels, each owning 512 words of the ring, two
  // consecutive samples a word
  localparam int unsigned SNAP_CHANNELS = 4;
  localparam int unsigned SNAP_CHANNEL_WIDTH = $clog2(SNAP_CHANNELS);
  localparam int unsigned SNAP_SAMPLE_WIDTH = 16;
  localparam int unsigned SNAP_PAIR_WIDTH = 2 * SNAP_SAMPLE_WIDTH;
  localparam int unsigned SNAP_CODE_WIDTH = 39;
  localparam int unsigned SNAP_REGION_SAMPLES = 1024;
  localparam int unsigned SNAP_REGION_WORDS = SNAP_REGION_SAMPLES / 2;
  localparam int unsigned SNAP_RING_WORDS = SNAP_CHANNELS * SNAP_REGION_WORDS;
  localparam int unsigned SNAP_RING_ADDR_WIDTH = $clog2(SNAP_RING_WORDS);
  // Register fields are wider than their legal ranges, so that a COMMIT can refuse them
  localparam int unsigned SNAP_PRE_WIDTH = 10;
  localparam int unsigned SNAP_LENGTH_WIDTH = 11;
  localparam int unsigned SNAP_PRE_MAX = 512;
  localparam int unsigned SNAP_LENGTH_MIN = 2;
  localparam int unsigned SNAP_LENGTH_MAX = SNAP_REGION_SAMPLES;
  localparam int unsigned SNAP_PRESCALE_WIDTH = 16;
  // Opens numbered since the fill start, at most 16 a sample, so exact for 2^48 samples
  localparam int unsigned SNAP_OPENS_WIDTH = 52;
  // Cycles that control holds a COMMIT changing SNAP_PRESCALE before it decodes it. The
  // snapshot unit divides the opens so far by the new prescale in that time, one bit a cycle.
  localparam int unsigned SNAP_PRESCALE_HOLD_CYCLES = 63;
  localparam int unsigned SNAP_SEQUENCE_WIDTH = 16;
  // Tap latency from the port cycle of a sample to its tap entry at the lane's edge. The
  // input stage shows a sample three cycles after its port cycle, RAW and BASELINE_SUB leave
  // one sample period after that and FAST and SHAPED three, so every tap entry of slot s
  // comes in a cycle of common phase s.
  localparam int unsigned SNAP_TAP_EARLY_PERIODS = 1;
  localparam int unsigned SNAP_TAP_LATE_PERIODS = 3;
  localparam int unsigned SNAP_TAP_EARLY_CYCLES = 3 + CYCLES_PER_SAMPLE * SNAP_TAP_EARLY_PERIODS;
  localparam int unsigned SNAP_TAP_LATE_CYCLES = 3 + CYCLES_PER_SAMPLE * SNAP_TAP_LATE_PERIODS;
  // Sample periods from the qualifying sample of an open to its decision
  localparam int unsigned SNAP_OPEN_DECISION = 6;
  // Candidates of one decision: a FORCE, a burst trigger pulse and an open a channel
  localparam int unsigned SNAP_MISS_WIDTH = $clog2(2 + NUM_CHANNELS + 1);
  // Header, two time words, PRE and LENGTH, then LENGTH/2 sample words and the status word
  localparam int unsigned WAVE_HEAD_WORDS = 4;
  localparam int unsigned WAVE_PACKET_WORDS_MAX = WAVE_HEAD_WORDS + SNAP_LENGTH_MAX / 2 + 1;
  localparam int unsigned WAVE_WORDS_WIDTH = $clog2(WAVE_PACKET_WORDS_MAX + 1);
  localparam int unsigned WAVE_BURST_MIN = WAVE_PACKET_WORDS_MAX;

  // Control
  localparam int unsigned APB_ADDR_WIDTH = 12;
  localparam int unsigned APB_DATA_WIDTH = 32;
  localparam int unsigned APB_PROT_WIDTH = 3;
  localparam int unsigned COUNTER_WIDTH = 32;
  localparam int unsigned COMMIT_TIMEOUT_SAMPLES = 131_072;
  localparam int unsigned STREAM_WIDTH = 32;

  // SECDED code of the buffer RAMs
  //
  // Data bit i sits at the i-th Hamming position, counting from 3, that is not
  // a power of two. The encoder and the decoder both read this one table, and
  // a narrower word uses its first entries.
  localparam int unsigned SECDED_MAX_DATA = EVENT_WIDTH;
  localparam int unsigned SECDED_POSITION_WIDTH = $clog2(
      SECDED_MAX_DATA + $clog2(SECDED_MAX_DATA) + 2
  );
  typedef logic [SECDED_MAX_DATA-1:0][SECDED_POSITION_WIDTH-1:0] secded_positions_t;

  // Only SECDED_POSITIONS calls this, so it never runs in simulation
  /* verilator coverage_off */
  function automatic secded_positions_t secded_table();
    secded_positions_t positions;
    int unsigned position;
    position = 3;
    for (int unsigned index = 0; index < SECDED_MAX_DATA; index++) begin
      while ((position & (position - 1)) == 0) begin
        position++;
      end
      positions[index] = SECDED_POSITION_WIDTH'(position);
      position++;
    end
    return positions;
  endfunction
  /* verilator coverage_on */

  localparam secded_positions_t SECDED_POSITIONS = secded_table();

  // Channel modes and event classes
  typedef enum logic {
    MODE_BASELINE_SUB = 1'b0,
    MODE_FIXED        = 1'b1
  } trigger_mode_e;

  typedef enum logic [1:0] {
    CLASS_NORMAL    = 2'd0,
    CLASS_ULTRAWIDE = 2'd1,
    CLASS_SATURATED = 2'd2,
    CLASS_RESERVED  = 2'd3
  } event_class_e;

  typedef enum logic [2:0] {
    PACKET_CARRY = 3'd0,
    PACKET_PPS   = 3'd1,
    PACKET_UTC   = 3'd2,
    PACKET_ENG   = 3'd3,
    PACKET_SPEC  = 3'd4,
    PACKET_BURST = 3'd5,
    PACKET_WAVE  = 3'd6
  } packet_type_e;

  // Snapshot mode, tap and candidate source. Mode 3 is refused at COMMIT.
  typedef enum logic [1:0] {
    SNAP_OFF        = 2'd0,
    SNAP_SINGLE     = 2'd1,
    SNAP_CONTINUOUS = 2'd2,
    SNAP_RESERVED   = 2'd3
  } snap_mode_e;

  typedef enum logic [1:0] {
    TAP_RAW          = 2'd0,
    TAP_BASELINE_SUB = 2'd1,
    TAP_FAST         = 2'd2,
    TAP_SHAPED       = 2'd3
  } snap_tap_e;

  typedef enum logic [1:0] {
    SOURCE_OPEN  = 2'd0,
    SOURCE_FORCE = 2'd1,
    SOURCE_BURST = 2'd2
  } snap_source_e;

  // Per-channel configuration, including each channel's copy of the lane-wide settings
  typedef struct packed {
    logic                            enable;
    trigger_mode_e                   mode;
    logic                            invert;
    logic signed [TRIM_WIDTH-1:0]    trim;
    logic signed [SAMPLE_WIDTH-1:0]  thr_lo;
    logic signed [SAMPLE_WIDTH-1:0]  thr_hi;
    logic [RISE_WIDTH-1:0]           rise;
    logic [FLAT_WIDTH-1:0]           flat;
    logic [PZ_M_WIDTH-1:0]           pz_m;
    logic [PZ_SHIFT_WIDTH-1:0]       pz_shift;
    logic [FAST_SHIFT_WIDTH-1:0]     fast_shift;
    logic [BASELINE_SHIFT_WIDTH-1:0] baseline_shift;
    logic [SLEW_WIDTH-1:0]           baseline_slew;
    logic [QUAL_WIDTH-1:0]           rise_qual;
    logic [QUAL_WIDTH-1:0]           fall_qual;
    logic [DURATION_WIDTH-1:0]       normal_deadtime;
    logic [DURATION_WIDTH-1:0]       sat_holdoff;
    logic [DURATION_WIDTH-1:0]       max_duration;
    logic [PEAK_DELAY_WIDTH-1:0]     peak_delay;
    logic [PILEUP_GUARD_WIDTH-1:0]   pileup_guard;
    logic [ENERGY_SHIFT_WIDTH-1:0]   energy_shift;
    logic [CFD_DELAY_WIDTH-1:0]      cfd_delay;
    logic [CFD_FRACTION_WIDTH-1:0]   cfd_fraction;
    logic [CFD_WINDOW_WIDTH-1:0]     cfd_window;
    logic [CFD_ARM_WIDTH-1:0]        cfd_arm;
    logic [VETO_WINDOW_WIDTH-1:0]    veto_window;
  } hdq_ch_cfg_t;

  typedef struct packed {
    logic                     enable;
    logic [CHANNEL_WIDTH-1:0] hi_gain;
    logic [CHANNEL_WIDTH-1:0] lo_gain;
  } hdq_pair_cfg_t;

  // Bin map of one channel's spectrum
  typedef struct packed {
    logic [SPEC_OFFSET_WIDTH-1:0] offset;
    logic [SPEC_SHIFT_WIDTH-1:0]  shift;
  } hdq_spec_bin_cfg_t;

  // Spectrum settings. The unit latches all but the budget and burst at a swap.
  typedef struct packed {
    logic                                 enable;
    logic [ENG_PERIOD_WIDTH-1:0]          period_ms;
    logic [NUM_CHANNELS-1:0]              mask;
    logic [BUDGET_WIDTH-1:0]              budget;
    logic [BUDGET_WIDTH-1:0]              burst;
    hdq_spec_bin_cfg_t [NUM_CHANNELS-1:0] bin_map;
  } hdq_spec_cfg_t;

  // One capture channel of the snapshot unit
  typedef struct packed {
    logic                     enable;
    logic [CHANNEL_WIDTH-1:0] channel;
  } hdq_snap_capture_cfg_t;

  // Snapshot settings. The unit takes all but the budget and burst when it arms, and the
  // scheduler takes those two at a packet boundary.
  typedef struct packed {
    snap_mode_e                                mode;
    snap_tap_e                                 tap;
    logic                                      burst_source;
    logic [NUM_CHANNELS-1:0]                   trig_mask;
    logic [SNAP_PRESCALE_WIDTH-1:0]            prescale;
    logic [SNAP_PRE_WIDTH-1:0]                 pre;
    logic [SNAP_LENGTH_WIDTH-1:0]              length;
    hdq_snap_capture_cfg_t [SNAP_CHANNELS-1:0] capture;
    logic [BUDGET_WIDTH-1:0]                   budget;
    logic [BUDGET_WIDTH-1:0]                   burst;
  } hdq_snap_cfg_t;

  // Settings outside the lanes
  typedef struct packed {
    logic [NUM_CHANNELS-1:0]       cpd_mask;
    logic                          veto_discard;
    logic [PAIR_WINDOW_WIDTH-1:0]  pair_window;
    hdq_pair_cfg_t [NUM_PAIRS-1:0] pairs;
    logic [BUDGET_WIDTH-1:0]       link_budget;
    logic [BUDGET_WIDTH-1:0]       budget_burst;
    logic [RESERVE_WIDTH-1:0]      min_reserve;
    logic [SHARE_WIDTH-1:0]        share;
    logic [RAMP_WIDTH-1:0]         ramp;
    logic [LFSR_WIDTH-1:0]         lfsr_seed;
    logic [ENG_PERIOD_WIDTH-1:0]   eng_period_ms;
    hdq_spec_cfg_t                 spec;
    hdq_snap_cfg_t                 snap;
  } hdq_sys_cfg_t;

  // The one configuration struct
  typedef struct packed {
    hdq_ch_cfg_t [NUM_CHANNELS-1:0] ch;
    hdq_sys_cfg_t                   sys;
  } hdq_cfg_t;

  // Direct controls and commands, outside shadow and commit
  typedef struct packed {
    logic                  acq_enable;
    logic [NUM_LANES-1:0]  test_pattern;
    logic                  burst_enable;
    logic                  realign;
    logic                  flush;
    logic                  time_set;
    logic [TIME_WIDTH-1:0] time_load;
  } hdq_command_t;

  // Event flags and the 64-bit event image, in packet bit order
  typedef struct packed {
    logic piled_up;
    logic paired;
    logic gain_low;
    logic veto;
    logic no_cfd;
    logic forced_close;
  } hdq_flags_t;

  typedef struct packed {
    logic                         is_event;
    logic [INSTANCE_ID_WIDTH-1:0] instance_id;
    logic [CHANNEL_WIDTH-1:0]     channel;
    event_class_e                 event_class;
    hdq_flags_t                   flags;
    logic [PAYLOAD_WIDTH-1:0]     payload;
    logic [STIME_LSB_WIDTH-1:0]   stime_lsb;
    logic [HALF_TIME_WIDTH-1:0]   ptime;
    logic [FRACTION_WIDTH-1:0]    fraction;
  } hdq_event_t;

  // Lane sample streams, one channel per cycle, slot equal to the common phase. Each
  // sample carries the CTRL.ACQ_EN of its sample period from the input stage on.
  typedef struct packed {
    logic                           valid;
    logic [SLOT_WIDTH-1:0]          slot;
    logic [INDEX_WIDTH-1:0]         index;
    logic signed [SAMPLE_WIDTH-1:0] x;
    logic                           saturated;
    logic                           acq;
  } hdq_sample_t;

  typedef struct packed {
    logic                           valid;
    logic [SLOT_WIDTH-1:0]          slot;
    logic [INDEX_WIDTH-1:0]         index;
    logic signed [SAMPLE_WIDTH-1:0] x;
    logic signed [SAMPLE_WIDTH-1:0] y;
    logic                           saturated;
    logic                           settled;
    logic                           acq;
  } hdq_bl_sample_t;

  typedef struct packed {
    logic                             valid;
    logic [SLOT_WIDTH-1:0]            slot;
    logic [INDEX_WIDTH-1:0]           index;
    logic signed [SAMPLE_WIDTH-1:0]   fast;
    logic signed [FAST_SUM_WIDTH-1:0] fast_sum;
    logic [FAST_SHIFT_WIDTH-1:0]      fast_shift;
    logic signed [TRAP_WIDTH-1:0]     trap;
    logic                             saturated;
    logic                             settled;
    logic                             restart;
    logic                             acq;
  } hdq_shaped_t;

  // Per-sample gate from the trigger back to the baseline
  typedef struct packed {
    logic                   valid;
    logic [SLOT_WIDTH-1:0]  slot;
    logic [INDEX_WIDTH-1:0] index;
    logic                   gate;
    logic                   holdoff;
    logic                   reacquire;
  } hdq_gate_t;

  // Per-sample channel status from the trigger
  typedef struct packed {
    logic                   valid;
    logic [SLOT_WIDTH-1:0]  slot;
    logic [INDEX_WIDTH-1:0] index;
    logic                   live;
    logic                   idle;
    logic                   schmitt_open;
    logic                   event_open;
    logic                   event_active;
    logic                   event_saturated;
  } hdq_ch_status_t;

  // A report sent by a forced apply before its report point is marked early. Only
  // assertions read the mark, so synthesis drops it.
  typedef struct packed {
    logic       valid;
    logic       early;
    hdq_event_t event_data;
  } hdq_report_t;

  // Outcome of a report at the pairing stage
  typedef struct packed {
    logic absorb;
    logic paired;
    logic gain_low;
  } hdq_pair_verdict_t;

  // Pairing stage: each channel's view of the pair settings, and the record of its
  // event from its qualification to its report. Ages count sample periods up to the
  // report point's reach.
  localparam int unsigned PAIR_AGE_WIDTH = $clog2(PAIR_REACH + 1);

  typedef struct packed {
    logic                     in_pair;
    logic                     high_gain;
    logic [CHANNEL_WIDTH-1:0] partner;
  } hdq_pair_view_t;

  typedef struct packed {
    logic                      pending;
    logic [PAIR_AGE_WIDTH-1:0] age;
    logic                      matched;
    logic                      high_gain;
    logic [CHANNEL_WIDTH-1:0]  partner;
    logic                      decided;
    logic                      keep;
  } hdq_pair_record_t;

  // Trigger to pulse stage, one channel per cycle
  typedef struct packed {
    logic                         valid;
    logic [SLOT_WIDTH-1:0]        slot;
    logic signed [TRAP_WIDTH-1:0] trap;
    logic [EVENT_TIME_WIDTH-1:0]  sample_time;
    logic                         record_start;
    logic                         event_open;
    logic                         peak;
    logic                         report;
    logic                         report_early;
    logic                         forced_close;
    logic                         saturated;
    logic                         piled_up;
    logic [DURATION_WIDTH-1:0]    duration;
  } hdq_trig_t;

  // Constant-fraction timing of the report in the pulse stage's last step
  typedef struct packed {
    logic                        valid;
    logic [SLOT_WIDTH-1:0]       slot;
    logic                        found;
    logic [EVENT_TIME_WIDTH-1:0] sample_time;
    logic [FRACTION_WIDTH-1:0]   fraction;
  } hdq_cfd_t;

  // Time base to the lanes
  typedef struct packed {
    logic                  locked;
    logic [SLOT_WIDTH-1:0] phase;
    logic                  sample_start;
    logic [TIME_WIDTH-1:0] sample_count;
  } hdq_time_t;

  // One lane's entry of the burst feed: a report that counts in FLUX
  typedef struct packed {
    logic                      valid;
    logic [SLOT_WIDTH-1:0]     slot;
    logic                      veto;
    logic [SPEC_BIN_WIDTH-1:0] bin;
  } hdq_burst_report_t;

  typedef struct packed {
    logic                              live;
    hdq_burst_report_t [NUM_LANES-1:0] lane;
  } hdq_burst_feed_t;

  // Trigger from the burst trigger block, one cycle a trigger
  typedef struct packed {
    logic                          valid;
    logic [BURST_NUMBER_WIDTH-1:0] number;
    logic [BURST_LEVEL_WIDTH-1:0]  level;
    logic [BURST_RANGE_WIDTH-1:0]  range_index;
    logic [NUM_INSTANCES-1:0]      instances;
  } hdq_burst_trigger_t;

  // Trigger word of the burst record (REC_INFO) and of the burst time packet
  typedef struct packed {
    logic [11:0]                   reserved_high;
    logic [NUM_INSTANCES-1:0]      instances;
    logic [1:0]                    reserved_low;
    logic [BURST_RANGE_WIDTH-1:0]  range_index;
    logic [BURST_LEVEL_WIDTH-1:0]  level;
    logic [BURST_NUMBER_WIDTH-1:0] number;
  } hdq_burst_word_t;

  // Header word of the time packets, and the second word of the PPS, UTC and burst packets
  typedef struct packed {
    logic                         is_event;
    logic [INSTANCE_ID_WIDTH-1:0] instance_id;
    packet_type_e                 packet_type;
    logic                         load;
    logic                         reserved;
    logic [HALF_TIME_WIDTH-1:0]   stime;
  } hdq_time_header_t;

  typedef struct packed {
    logic [3:0]                 reserved;
    logic [HALF_TIME_WIDTH-1:0] ptime;
    logic [FRACTION_WIDTH-1:0]  fraction;
  } hdq_time_ptime_t;

  // Packet word streams into the serializer
  typedef struct packed {
    logic                    valid;
    logic                    last;
    logic [STREAM_WIDTH-1:0] data;
  } hdq_word_t;

  // Waveform packet words into the scheduler. Words is the length of the packet, steady
  // from its header to its last word, so the scheduler can take every credit at the header.
  typedef struct packed {
    logic                        valid;
    logic                        last;
    logic [WAVE_WORDS_WIDTH-1:0] words;
    logic [STREAM_WIDTH-1:0]     data;
  } hdq_wave_word_t;

  // One tap entry a lane and cycle, registered at the lane's edge. Value is the sample
  // word as the waveform packet carries it, and 0 for an invalid sample.
  typedef struct packed {
    logic                         valid;
    logic [SLOT_WIDTH-1:0]        slot;
    snap_tap_e                    tap;
    logic [SNAP_SAMPLE_WIDTH-1:0] value;
  } hdq_snap_tap_t;

  // A Schmitt open of one lane, one cycle after the trigger status of its qualifying
  // sample q. Lag is q minus the open sample, RISE_QUAL - 1 of the set in force at q.
  typedef struct packed {
    logic                  valid;
    logic [SLOT_WIDTH-1:0] slot;
    logic [QUAL_WIDTH-1:0] lag;
  } hdq_snap_open_t;

  // Snapshot commands from control, one-cycle pulses in the cycle after the CMD write
  typedef struct packed {
    logic arm;
    logic force_record;
    logic abort_record;
  } hdq_snap_cmd_t;

  // Shadow SNAP_PRESCALE of a COMMIT that changes it, with a pulse when control starts to
  // hold the COMMIT
  typedef struct packed {
    logic                           start;
    logic [SNAP_PRESCALE_WIDTH-1:0] value;
  } hdq_snap_prescale_t;

  // Snapshot state and counter increments into control
  typedef struct packed {
    logic                       armed;
    logic                       filling;
    logic                       sending;
    logic                       ready;
    logic                       captured;
    logic [SNAP_MISS_WIDTH-1:0] missed;
    logic                       corrected;
    logic                       uncorrectable;
  } hdq_snap_status_t;

  // Per-channel counter increments into the rates unit
  typedef struct packed {
    logic       flux;
    logic [1:0] lost;
    logic       sent;
    logic       normal;
    logic       ultrawide;
    logic       saturated;
    logic       pileup;
  } hdq_count_inc_t;

  // APB4 request and response
  typedef struct packed {
    logic                        psel;
    logic                        penable;
    logic                        pwrite;
    logic [APB_ADDR_WIDTH-1:0]   paddr;
    logic [APB_DATA_WIDTH-1:0]   pwdata;
    logic [APB_DATA_WIDTH/8-1:0] pstrb;
    logic [APB_PROT_WIDTH-1:0]   pprot;
  } hdq_apb_req_t;

  typedef struct packed {
    logic [APB_DATA_WIDTH-1:0] prdata;
    logic                      pready;
    logic                      pslverr;
  } hdq_apb_rsp_t;

  // Bytes of a register write that pstrb selects, over the old value
  function automatic logic [APB_DATA_WIDTH-1:0] merge_bytes(
      input logic [APB_DATA_WIDTH-1:0] old_value, input logic [APB_DATA_WIDTH-1:0] new_value,
      input logic [APB_DATA_WIDTH/8-1:0] strb);
    logic [APB_DATA_WIDTH-1:0] merged;
    merged = old_value;
    for (int byte_index = 0; byte_index < APB_DATA_WIDTH / 8; byte_index++) begin
      if (strb[byte_index]) begin
        merged[8*byte_index+:8] = new_value[8*byte_index+:8];
      end
    end
    return merged;
  endfunction

  // Kinds of register in the register files, which decide the refused accesses
  typedef enum logic [2:0] {
    KIND_NONE,
    KIND_READ_ONLY,
    KIND_READ_WRITE,
    KIND_WRITE_ONLY,
    KIND_CLEAR,
    KIND_SHADOW,
    KIND_COUNTER
  } hdq_reg_kind_e;

  // Counter bank read port, from control to rates
  typedef struct packed {
    logic                      valid;
    logic [APB_ADDR_WIDTH-1:0] addr;
  } hdq_cnt_req_t;

  typedef struct packed {
    logic                      valid;
    logic [APB_DATA_WIDTH-1:0] data;
  } hdq_cnt_rsp_t;

  // Event buffer enqueue and dequeue
  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    hdq_event_t               event_data;
  } hdq_enq_req_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
  } hdq_deq_req_t;

  typedef struct packed {
    logic                     valid;
    logic [CHANNEL_WIDTH-1:0] channel;
    logic                     uncorrectable;
    hdq_event_t               event_data;
  } hdq_deq_rsp_t;

  // Spectra unit status into control. Errors count bank words, one a port and cycle.
  typedef struct packed {
    logic                              integrating;
    logic                              readout_busy;
    logic                              overrun;
    logic [SPEC_ERROR_COUNT_WIDTH-1:0] corrected;
    logic [SPEC_ERROR_COUNT_WIDTH-1:0] uncorrectable;
  } hdq_spec_status_t;

  // Status and error summary into control
  typedef struct packed {
    logic [NUM_LANES-1:0]          lane_locked;
    logic [NUM_LANES-1:0]          align_error;
    logic [NUM_LANES-1:0]          pattern_error;
    logic                          buffer_ready;
    logic                          flush_busy;
    logic [SINGLE_ERROR_WIDTH-1:0] single_errors;
    logic                          double_error;
    logic [TIME_DROP_WIDTH-1:0]    time_fifo_drops;
    logic                          eng_merged;
    logic                          pipeline_empty;
    hdq_spec_status_t              spec;
    logic                          burst_trigger;
  } hdq_status_t;

  // Register map
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ID = 12'h000;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_VERSION = 12'h004;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CTRL = 12'h008;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COMMIT = 12'h00C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CMD = 12'h010;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_STATUS = 12'h014;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_COMMIT_PENDING = 12'h018;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_STATUS = 12'h01C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_IRQ_MASK = 12'h020;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIME_LOAD_HI = 12'h024;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIME_LOAD_LO = 12'h028;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIME_NOW_HI = 12'h02C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_TIME_NOW_LO = 12'h030;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PPS_PERIOD = 12'h034;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ERROR_COUNTS = 12'h038;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_LANE_STATUS = 12'h03C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PATTERN_ERRORS_BASE = 12'h040;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CONFIG_CORRECTIONS = 12'h054;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_OVERRUNS = 12'h058;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_ERRORS = 12'h05C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BURST_COUNT = 12'h060;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_CAPTURES = 12'h064;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_MISSED = 12'h068;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_ERRORS = 12'h06C;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_NORMAL_DEADTIME = 12'h080;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SAT_HOLDOFF = 12'h084;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MAX_DURATION = 12'h088;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_QUAL = 12'h08C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_FILTER = 12'h090;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ENERGY = 12'h094;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CFD = 12'h098;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_VETO = 12'h09C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_CPD_MASK = 12'h0A0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PAIR_WINDOW = 12'h0A4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_LINK_BUDGET = 12'h0A8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_BUDGET_BURST = 12'h0AC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_MIN_RESERVE = 12'h0B0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SHARE = 12'h0B4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_RAMP = 12'h0B8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_LFSR_SEED = 12'h0BC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_ENG_PERIOD = 12'h0C0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_CTRL = 12'h0C4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_PERIOD = 12'h0C8;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_MASK = 12'h0CC;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_BUDGET = 12'h0D0;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SPEC_BURST = 12'h0D4;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_PAIR_BASE = 12'h0E0;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_CHANNEL_BASE = 12'h100;
  localparam int unsigned CHANNEL_STRIDE = 'h20;
  localparam int unsigned CH_THR_OFFSET = 'h00;
  localparam int unsigned CH_MODE_OFFSET = 'h04;
  localparam int unsigned CH_TRIM_OFFSET = 'h08;
  localparam int unsigned CH_SHAPE_OFFSET = 'h0C;
  localparam int unsigned CH_PZ_OFFSET = 'h10;
  localparam int unsigned CH_SPEC_OFFSET = 'h14;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_CAPTURE_BASE = 12'h300;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_CTRL = 12'h310;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_TRIG_MASK = 12'h314;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_PRESCALE = 12'h318;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_PRE = 12'h31C;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_SNAP_LENGTH = 12'h320;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAVE_BUDGET = 12'h324;
  localparam logic [APB_ADDR_WIDTH-1:0] REG_WAVE_BURST = 12'h328;

  localparam logic [APB_ADDR_WIDTH-1:0] REG_COUNTER_BASE = 12'h400;
  localparam int unsigned COUNTER_STRIDE = 'h40;
  localparam int unsigned CNT_FLUX = 0;
  localparam int unsigned CNT_LOST = 1;
  localparam int unsigned CNT_SENT = 2;
  localparam int unsigned CNT_RESIDENT = 3;
  localparam int unsigned CNT_LIVE = 4;
  localparam int unsigned CNT_NORMAL = 5;
  localparam int unsigned CNT_ULTRAWIDE = 6;
  localparam int unsigned CNT_SATURATED = 7;
  localparam int unsigned CNT_PILEUP = 8;
  localparam int unsigned CNT_MERGED = 9;
  localparam int unsigned CNT_VETOED = 10;
  localparam int unsigned CNT_BASELINE = 11;
  localparam int unsigned COUNTERS_PER_CHANNEL = 12;

  localparam logic [31:0] ID_VALUE = 32'h4844_5141;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0300;

  // Reset values of the configuration
  localparam hdq_ch_cfg_t CH_CFG_RESET = '{
      enable: 1'b1,
      mode: MODE_BASELINE_SUB,
      invert: 1'b0,
      trim: '0,
      thr_lo: 16'sd40,
      thr_hi: 16'sd64,
      rise: 8'd32,
      flat: 8'd16,
      pz_m: '0,
      pz_shift: 4'd0,
      fast_shift: 2'd2,
      baseline_shift: 3'd4,
      baseline_slew: 16'd16,
      rise_qual: 8'd12,
      fall_qual: 8'd12,
      normal_deadtime: 16'd450,
      sat_holdoff: 16'd7875,
      max_duration: 16'd15750,
      peak_delay: 10'd40,
      pileup_guard: 8'd8,
      energy_shift: 5'd6,
      cfd_delay: 4'd4,
      cfd_fraction: 3'd4,
      cfd_window: 8'd16,
      cfd_arm: 16'd512,
      veto_window: 10'd0
  };

  localparam hdq_spec_bin_cfg_t SPEC_BIN_CFG_RESET = '{offset: '0, shift: 4'd7};

  localparam hdq_snap_cfg_t SNAP_CFG_RESET = '{
      mode: SNAP_OFF,
      tap: TAP_RAW,
      burst_source: 1'b0,
      trig_mask: '0,
      prescale: 16'd1,
      pre: 10'd256,
      length: 11'd1024,
      capture: '{
          '{enable: 1'b0, channel: 4'd3},
          '{enable: 1'b0, channel: 4'd2},
          '{enable: 1'b0, channel: 4'd1},
          '{enable: 1'b0, channel: 4'd0}
      },
      budget: 16'd4500,
      burst: 16'd1024
  };

  localparam hdq_sys_cfg_t SYS_CFG_RESET = '{
      cpd_mask: '0,
      veto_discard: 1'b0,
      pair_window: 8'd4,
      pairs: '0,
      link_budget: 16'd4500,
      budget_burst: 16'd64,
      min_reserve: 9'd16,
      share: 12'd256,
      ramp: 4'd6,
      lfsr_seed: 16'hACE1,
      eng_period_ms: 10'd1000,
      spec: '{
          enable: 1'b0,
          period_ms: 10'd1000,
          mask: '1,
          budget: 16'd4500,
          burst: 16'd1024,
          bin_map: {NUM_CHANNELS{SPEC_BIN_CFG_RESET}}
      },
      snap: SNAP_CFG_RESET
  };

  // Event payload helpers
  //
  // Four-bit exponent and three mantissa bits below the hidden leading one
  function automatic logic [COMPRESSED_WIDTH-1:0] compress_energy(
      input logic [ENERGY_WIDTH-1:0] energy);
    logic [3:0] msb;
    msb = 4'd0;
    for (int bit_index = 0; bit_index < ENERGY_WIDTH; bit_index++) begin
      if (energy[bit_index]) begin
        msb = 4'(bit_index);
      end
    end
    if (energy < 16'd8) begin
      return {4'd0, energy[2:0]};
    end
    return {4'(msb - 4'd2), 3'(energy >> (msb - 4'd3))};
  endfunction

  function automatic logic [DURATION_FIELD_WIDTH-1:0] duration_field(
      input logic [DURATION_WIDTH-1:0] duration);
    logic [DURATION_WIDTH-1:0] coarse;
    coarse = duration >> DURATION_UNIT_SHIFT;
    return (coarse > 16'd1023) ? 10'd1023 : coarse[DURATION_FIELD_WIDTH-1:0];
  endfunction

  // Counter and selection helpers
  //
  // A package function cannot take parameters, so each helper is a static function of a
  // class that carries the widths, called as saturating#(8, 3)::add(count, addend).
  virtual class saturating #(
      parameter int unsigned WIDTH        = 1,
      parameter int unsigned ADDEND_WIDTH = 1
  );
    // Sum that holds at all ones
    static function automatic logic [WIDTH-1:0] add(
        input logic [WIDTH-1:0] count, input logic [ADDEND_WIDTH-1:0] addend);
      logic [WIDTH:0] sum;
      sum = {1'b0, count} + (WIDTH + 1)'(addend);
      return sum[WIDTH] ? '1 : sum[WIDTH-1:0];
    endfunction
  endclass

  virtual class lowest_set #(
      parameter int unsigned WIDTH = 2
  );
    // Index of the lowest set bit, zero when none is set
    static function automatic logic [$clog2(WIDTH)-1:0] index(input logic [WIDTH-1:0] bits);
      logic [$clog2(WIDTH)-1:0] found;
      found = '0;
      for (int position = WIDTH - 1; position >= 0; position--) begin
        if (bits[position]) begin
          found = $clog2(WIDTH)'(position);
        end
      end
      return found;
    endfunction
  endclass

endpackage
