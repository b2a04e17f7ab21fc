// Pairing and veto stage unit test: directed and random opens and reports, checked against
// a model of the pairing and veto rules written from the specification
module tb;
  import hdq_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1.111 clk = ~clk;

  hdq_cfg_t                          cfg;
  hdq_report_t    [   NUM_LANES-1:0] lane_report;
  hdq_ch_status_t [   NUM_LANES-1:0] lane_status;
  hdq_report_t    [   NUM_LANES-1:0] admit_report;
  logic           [NUM_CHANNELS-1:0] merged_inc;
  logic           [NUM_CHANNELS-1:0] vetoed_inc;

  hdq_pairveto dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .lane_report (lane_report),
      .lane_status (lane_status),
      .admit_report(admit_report),
      .merged_inc  (merged_inc),
      .vetoed_inc  (vetoed_inc)
  );

  // In the lane a report leaves the pulse stage five cycles after the trigger's
  // status of its report sample, and we keep that spacing here. Statuses stand for
  // the qualifying sample q, so an open here is the sample at which the rise qualifies.
  localparam int ReportLatency = 5;
  localparam int CpdChannel = 15;
  localparam int MinReportGap = 16;
  localparam int NoSaturation = 1 << 30;

  // One planned or drawn event of a channel
  typedef struct {
    int   open_period;
    int   report_period;
    int   saturated_from;
    int   saturated_until;
    logic forced;
  } event_plan_t;

  // Stimulus state, per channel
  int unsigned       period = 0;
  logic        [1:0] slot = 2'd0;
  int                cpd_opens         [NUM_CHANNELS] [            $];
  logic              pending           [NUM_CHANNELS];
  event_plan_t       current           [NUM_CHANNELS];
  int                last_report       [NUM_CHANNELS];
  event_plan_t       planned           [NUM_CHANNELS] [            $];
  hdq_report_t       report_pipe       [   NUM_LANES] [ReportLatency];
  logic              directed = 1'b0;
  int unsigned       open_percent;
  int unsigned       partner_percent;
  int                random_gap_spread;
  int                report_floor;

  // Statuses of one lane invalid for a range of periods, as in a relock
  int                invalid_lane = -1;
  int                invalid_from;
  int                invalid_until;

  // Settings changes at a given period, applied in its slot 2
  typedef struct {
    int           period;
    hdq_sys_cfg_t sys;
  } cfg_change_t;
  cfg_change_t cfg_changes[$];
  int unsigned random_commit_percent;

  // Model of the pairing rules
  typedef struct {
    logic live;
    int   open_period;
    logic matched;
    int   partner;
    logic high_gain;
    logic decided;
    logic keep;
    int   saturated_from;
    int   saturated_until;
  } model_event_t;

  typedef struct {
    int   channel;
    int   open_period;
    int   veto_until;
    logic absorbed;
    logic paired;
    logic gain_low;
  } expected_t;

  model_event_t model              [NUM_CHANNELS];
  logic         model_new          [NUM_CHANNELS];
  event_plan_t  model_new_event    [NUM_CHANNELS];
  hdq_sys_cfg_t model_sys;
  expected_t    expected           [NUM_CHANNELS] [$];

  // Results
  int           errors = 0;
  int unsigned  events = 0;
  int unsigned  vetoes = 0;
  int unsigned  discards = 0;
  int unsigned  quick_reopens = 0;
  int unsigned  pulses_matched = 0;
  int unsigned  low_kept = 0;
  int unsigned  ties = 0;
  int unsigned  vetoed_kept = 0;
  int unsigned  merged_seen        [NUM_CHANNELS];
  int unsigned  vetoed_seen        [NUM_CHANNELS];
  int unsigned  merged_model       [NUM_CHANNELS];
  int unsigned  vetoed_model       [NUM_CHANNELS];
  logic         seen_veto          [int];
  expected_t    seen_result        [int];

  function automatic int event_key(int channel, int open_period);
    return open_period * NUM_CHANNELS + channel;
  endfunction

  // A report sent early by a forced apply counts CPD opens up to its report point only
  function automatic logic model_veto(int channel, int open_period, int veto_until);
    int window;
    if (cfg.sys.cpd_mask[channel]) return 1'b0;
    window = int'(cfg.ch[channel].veto_window);
    for (int cpd = 0; cpd < NUM_CHANNELS; cpd++) begin
      if (!cfg.sys.cpd_mask[cpd] || !cfg.ch[cpd].enable) continue;
      for (int i = 0; i < cpd_opens[cpd].size(); i++) begin
        if (cpd_opens[cpd][i] >= open_period - window && cpd_opens[cpd][i] <= open_period + window
            && cpd_opens[cpd][i] <= veto_until)
          return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic logic plan_saturated(event_plan_t plan, int sample);
    return sample >= plan.saturated_from && sample < plan.saturated_until;
  endfunction

  function automatic logic lane_invalid(int lane, int sample);
    return (lane == invalid_lane || invalid_lane == NUM_LANES) && sample >= invalid_from
        && sample < invalid_until;
  endfunction

  // An invalid sample holds the trigger state, so the last valid sample stands for it
  function automatic logic model_saturated(int channel, int sample);
    if (lane_invalid(channel / NUM_SLOTS, sample)) sample = invalid_from - 1;
    return sample >= model[channel].saturated_from && sample < model[channel].saturated_until;
  endfunction

  // Pairs of a settings set, as channel to partner and role
  function automatic int partner_in(hdq_sys_cfg_t sys, int channel, output logic high_gain);
    high_gain = 1'b0;
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (!sys.pairs[pair].enable) continue;
      if (int'(sys.pairs[pair].hi_gain) == channel) begin
        high_gain = 1'b1;
        return int'(sys.pairs[pair].lo_gain);
      end
      if (int'(sys.pairs[pair].lo_gain) == channel) return int'(sys.pairs[pair].hi_gain);
    end
    return -1;
  endfunction

  // A random legal pair set over the non-CPD channels
  function automatic hdq_sys_cfg_t random_pairs(hdq_sys_cfg_t sys);
    int channels[$];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel != CpdChannel) channels.push_back(channel);
    end
    channels.shuffle();
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      if (2 * pair + 1 >= channels.size()) begin
        sys.pairs[pair] = '0;
        continue;
      end
      sys.pairs[pair].enable  = $urandom_range(3) != 0;
      sys.pairs[pair].hi_gain = 4'(channels[2*pair]);
      sys.pairs[pair].lo_gain = 4'(channels[2*pair+1]);
    end
    sys.pair_window = 8'($urandom_range(PAIR_WINDOW_MAX));
    return sys;
  endfunction

  // Matching of the events that qualified in period q, with the settings of its M(q) + 22
  task automatic model_match(int q);
    logic opened[NUM_CHANNELS];
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      opened[channel] = model_new[channel] && model_new_event[channel].open_period == q;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (!opened[channel]) continue;
      model_new[channel] = 1'b0;
      if (model[channel].live) begin
        $error("model: channel %0d opened with a live event", channel);
        errors++;
      end
      model[channel] = '{
          live: 1'b1,
          open_period: q,
          matched: 1'b0,
          partner: -1,
          high_gain: 1'b0,
          decided: 1'b0,
          keep: 1'b0,
          saturated_from: model_new_event[channel].saturated_from,
          saturated_until: model_new_event[channel].saturated_until
      };
    end
    for (int pair = 0; pair < NUM_PAIRS; pair++) begin
      int   high;
      int   low;
      logic match;
      if (!model_sys.pairs[pair].enable) continue;
      high  = int'(model_sys.pairs[pair].hi_gain);
      low   = int'(model_sys.pairs[pair].lo_gain);
      match = 1'b0;
      if (opened[high] && opened[low]) begin
        match = 1'b1;
      end else if (opened[high] && model[low].live && !model[low].matched
                   && q - model[low].open_period <= int'(model_sys.pair_window)) begin
        match = 1'b1;
      end else if (opened[low] && model[high].live && !model[high].matched
                   && q - model[high].open_period <= int'(model_sys.pair_window)) begin
        match = 1'b1;
      end
      if (match) begin
        model[high].matched   = 1'b1;
        model[high].partner   = low;
        model[high].high_gain = 1'b1;
        model[low].matched    = 1'b1;
        model[low].partner    = high;
        model[low].high_gain  = 1'b0;
        pulses_matched++;
      end
    end
  endtask

  // A report entering the stage, in arrival order
  task automatic model_enter(int channel, int report_sample, logic same_cycle_partner,
                             logic forced);
    expected_t result;
    result = '{
        channel: channel,
        open_period: model[channel].open_period,
        veto_until: forced ? report_sample : NoSaturation,
        default: 1'b0
    };
    if (!model[channel].live) begin
      $error("model: report of channel %0d with no event", channel);
      errors++;
    end
    if (model[channel].matched) begin
      if (!model[channel].decided) begin
        int   high;
        logic keep_low;
        high = model[channel].high_gain ? channel : model[channel].partner;
        keep_low = model_saturated(high, report_sample);
        model[channel].keep = model[channel].high_gain ? !keep_low : keep_low;
        model[model[channel].partner].decided = 1'b1;
        model[model[channel].partner].keep = !model[channel].keep;
        if (keep_low) low_kept++;
        if (same_cycle_partner) ties++;
      end
      result.absorbed = !model[channel].keep;
      result.paired   = model[channel].keep;
      result.gain_low = model[channel].keep && !model[channel].high_gain;
    end
    model[channel].live = 1'b0;
    expected[channel].push_back(result);
  endtask

  function automatic logic open_due(int channel);
    if (directed) begin
      if (planned[channel].size() != 0 && planned[channel][0].open_period == int'(period)) begin
        return 1'b1;
      end
      return 1'b0;
    end
    return $urandom_range(999) < open_percent;
  endfunction

  // Open the planned event in this sample, for the stage and for the model
  function automatic void open_event(int lane, int channel, event_plan_t plan);
    lane_status[lane].event_open = 1'b1;
    lane_status[lane].event_saturated = plan_saturated(plan, int'(period));
    pending[channel] = 1'b1;
    current[channel] = plan;
    model_new[channel] = 1'b1;
    model_new_event[channel] = plan;
  endfunction

  // Stimulus, one slot a cycle on every lane
  always @(negedge clk) begin
    if (!rst_n) begin
      lane_status = '0;
      lane_report = '0;
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        for (int stage = 0; stage < ReportLatency; stage++) begin
          report_pipe[lane][stage] = '0;
        end
      end
    end else begin
      int entered_channel[NUM_LANES];

      // Settings, always in slot 2
      if (slot == 2'd2) begin
        while (cfg_changes.size() != 0 && cfg_changes[0].period <= int'(period)) begin
          cfg.sys = cfg_changes.pop_front().sys;
        end
        if (!directed && $urandom_range(999) < random_commit_percent) begin
          cfg.sys = random_pairs(cfg.sys);
        end
      end
      // The stage takes the pair settings of period q in the cycle after its last status
      if (slot == 2'd0) model_sys = cfg.sys;

      for (int lane = 0; lane < NUM_LANES; lane++) begin
        int channel;
        hdq_report_t report;
        channel = lane * NUM_SLOTS + int'(slot);
        lane_status[lane] = '0;
        report = '0;
        lane_status[lane].valid = !lane_invalid(lane, int'(period));
        lane_status[lane].slot = slot;
        lane_status[lane].index = 8'(period);

        // A report at its report point, else maybe an open
        if (!lane_status[lane].valid) begin
          // Nothing happens on an invalid sample
        end else if (pending[channel]) begin
          lane_status[lane].event_saturated = plan_saturated(current[channel], int'(period));
          if (int'(period) >= current[channel].report_period) begin
            report.valid = 1'b1;
            report.event_data.channel = 4'(channel);
            report.event_data.ptime = 24'(current[channel].open_period);
            report.event_data.flags.forced_close = current[channel].forced;
            report.early = current[channel].forced;
            // The stage passes the class through, so a third of the clean events are
            // labelled ULTRAWIDE to cover its absorbs and discards too
            if (plan_saturated(current[channel], int'(period))) begin
              report.event_data.event_class = CLASS_SATURATED;
            end else if (current[channel].open_period % 3 == 0) begin
              report.event_data.event_class = CLASS_ULTRAWIDE;
            end else begin
              report.event_data.event_class = CLASS_NORMAL;
            end
            pending[channel] = 1'b0;
            last_report[channel] = int'(period);
          end
        end else if (open_due(channel)) begin
          lane_status[lane].schmitt_open = 1'b1;
          if (cfg.sys.cpd_mask[channel]) begin
            cpd_opens[channel].push_back(period);
            if (directed) void'(planned[channel].pop_front());
          end else begin
            event_plan_t plan;
            if (directed) begin
              plan = planned[channel].pop_front();
            end else begin
              plan.open_period = period;
              plan.report_period = period + report_floor + $urandom_range(random_gap_spread);
              plan.forced = 1'b0;
              plan.saturated_from = NoSaturation;
              plan.saturated_until = NoSaturation;
              if ($urandom_range(2) == 0) begin
                plan.saturated_from = period + $urandom_range(report_floor + random_gap_spread);
                plan.saturated_until = $urandom_range(1) ? NoSaturation :
                    plan.saturated_from + 1 + $urandom_range(4);
              end
            end
            open_event(lane, channel, plan);
            if (int'(period) - last_report[channel] <= 2) quick_reopens++;
            // Draw the partner's open near this one
            if (!directed && $urandom_range(99) < partner_percent) begin
              logic high_gain;
              int   partner;
              partner = partner_in(cfg.sys, channel, high_gain);
              if (partner >= 0 && !pending[partner] && planned[partner].size() == 0) begin
                event_plan_t partner_plan;
                partner_plan = plan;
                partner_plan.open_period = period + $urandom_range(cfg.sys.pair_window + 2);
                if (partner_plan.open_period <= last_report[partner]) begin
                  partner_plan.open_period = last_report[partner] + 1;
                end
                partner_plan.report_period =
                    partner_plan.open_period + report_floor + $urandom_range(random_gap_spread);
                if ($urandom_range(1)) begin
                  partner_plan.saturated_from = NoSaturation;
                end
                planned[partner].push_back(partner_plan);
              end
            end
          end
        end
        // Planned partner opens in random runs
        if (!directed && !pending[channel] && planned[channel].size() != 0
            && planned[channel][0].open_period <= int'(period)
            && !lane_status[lane].schmitt_open && !report.valid) begin
          event_plan_t plan;
          plan = planned[channel].pop_front();
          if (plan.open_period == int'(period) && int'(period) > last_report[channel]) begin
            lane_status[lane].schmitt_open = 1'b1;
            open_event(lane, channel, plan);
          end
        end

        lane_report[lane] = report_pipe[lane][ReportLatency-1];
        for (int stage = ReportLatency - 1; stage > 0; stage--) begin
          report_pipe[lane][stage] = report_pipe[lane][stage-1];
        end
        report_pipe[lane][0] = report;
      end

      // Reports entering the stage this cycle, high gain first
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        entered_channel[lane] = lane_report[lane].valid ? int'(lane_report[lane].event_data.channel)
            : -1;
      end
      for (int pass = 0; pass < 2; pass++) begin
        for (int lane = 0; lane < NUM_LANES; lane++) begin
          int   channel;
          logic partner_here;
          channel = entered_channel[lane];
          if (channel < 0) continue;
          if ((pass == 0) != (model[channel].matched && model[channel].high_gain)) continue;
          partner_here = 1'b0;
          for (int other = 0; other < NUM_LANES; other++) begin
            if (model[channel].matched && entered_channel[other] == model[channel].partner)
              partner_here = 1'b1;
          end
          // Report sample: the report's status went out ReportLatency cycles earlier
          model_enter(channel, (int'(period) * NUM_SLOTS + int'(slot) - ReportLatency) / NUM_SLOTS,
                      partner_here, lane_report[lane].event_data.flags.forced_close);
        end
      end

      // Matching, in the cycle the stage takes the period that just ended, after the
      // reports that enter in that cycle
      if (slot == 2'd0 && period > 0) model_match(int'(period) - 1);

      if (slot == 2'd3) period++;
      slot = slot + 1'b1;
    end
  end

  // Checker
  always @(posedge clk) begin
    if (rst_n) begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        if (admit_report[lane].valid) begin
          int channel;
          expected_t exp;
          logic vetoed;
          channel = admit_report[lane].event_data.channel;
          if (expected[channel].size() == 0) begin
            $error("unexpected report on channel %0d", channel);
            errors++;
          end else begin
            exp = expected[channel].pop_front();
            vetoed = model_veto(channel, exp.open_period, exp.veto_until);
            events++;
            seen_veto[event_key(channel, exp.open_period)] =
                admit_report[lane].event_data.flags.veto;
            seen_result[event_key(channel, exp.open_period)] = exp;
            if (exp.absorbed) begin
              $error("channel %0d open %0d: absorbed report reached admission", channel,
                     exp.open_period);
              errors++;
            end else if (vetoed && cfg.sys.veto_discard) begin
              $error("channel %0d open %0d: vetoed report should have been discarded", channel,
                     exp.open_period);
              errors++;
            end else if (admit_report[lane].event_data.flags.veto != vetoed) begin
              $error("channel %0d open %0d: veto flag %0d, expected %0d", channel, exp.open_period,
                     admit_report[lane].event_data.flags.veto, vetoed);
              errors++;
            end
            if (admit_report[lane].event_data.flags.paired != exp.paired ||
                admit_report[lane].event_data.flags.gain_low != exp.gain_low) begin
              $error("channel %0d open %0d: PAIRED %0d GAIN_LOW %0d, expected %0d %0d", channel,
                     exp.open_period, admit_report[lane].event_data.flags.paired,
                     admit_report[lane].event_data.flags.gain_low, exp.paired, exp.gain_low);
              errors++;
            end
            if (vetoed && !exp.absorbed) begin
              vetoes++;
              vetoed_model[channel]++;
              if (exp.paired) vetoed_kept++;
            end
          end
        end
      end
      for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
        if (merged_inc[channel]) merged_seen[channel]++;
        if (vetoed_inc[channel]) vetoed_seen[channel]++;
        if (merged_inc[channel] && vetoed_inc[channel]) begin
          $error("channel %0d: one report counted in MERGED and VETOED", channel);
          errors++;
        end
        if (merged_inc[channel] || vetoed_inc[channel] && cfg.sys.veto_discard) begin
          expected_t exp;
          if (expected[channel].size() == 0) begin
            $error("channel %0d: count with no report due", channel);
            errors++;
          end else begin
            exp = expected[channel].pop_front();
            events++;
            seen_result[event_key(channel, exp.open_period)] = exp;
            if (merged_inc[channel]) begin
              merged_model[channel]++;
              if (!exp.absorbed) begin
                $error("channel %0d open %0d: counted in MERGED, expected to go on", channel,
                       exp.open_period);
                errors++;
              end
            end else begin
              seen_veto[event_key(channel, exp.open_period)] = 1'b1;
              discards++;
              vetoes++;
              vetoed_model[channel]++;
              if (exp.paired) vetoed_kept++;
              if (exp.absorbed || !model_veto(channel, exp.open_period, exp.veto_until)) begin
                $error("channel %0d open %0d: discarded, expected absorbed %0d vetoed %0d",
                       channel, exp.open_period, exp.absorbed, model_veto(channel, exp.open_period,
                                                                          exp.veto_until));
                errors++;
              end
            end
          end
        end
      end
    end
  end

  task automatic start_case(input int veto_window, input logic discard);
    rst_n = 1'b0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cpd_opens[channel].delete();
      expected[channel].delete();
      planned[channel].delete();
      pending[channel] = 1'b0;
      last_report[channel] = -100;
      model[channel] = '{
          live: 1'b0,
          partner: -1,
          open_period: 0,
          saturated_from: 0,
          saturated_until: 0,
          default: 1'b0
      };
      model_new[channel] = 1'b0;
      merged_seen[channel] = 0;
      vetoed_seen[channel] = 0;
      merged_model[channel] = 0;
      vetoed_model[channel] = 0;
      cfg.ch[channel].veto_window = 10'(veto_window);
    end
    cfg_changes.delete();
    invalid_lane = -1;
    seen_veto.delete();
    seen_result.delete();
    cfg.sys.veto_discard = discard;
    period = 0;
    slot = 2'd0;
    repeat (3) @(negedge clk);
  endtask

  task automatic finish_case(input string name);
    int longest;
    longest = report_floor + random_gap_spread + 2 * PAIR_WINDOW_MAX + 8;
    open_percent = 0;
    random_commit_percent = 0;
    repeat ((longest + 40) * 4) @(negedge clk);
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (expected[channel].size() != 0 || pending[channel]) begin
        $error("%s: channel %0d: %0d reports missing", name, channel, expected[channel].size());
        errors++;
      end
      if (merged_seen[channel] != merged_model[channel] ||
          vetoed_seen[channel] != vetoed_model[channel]) begin
        $error("%s: channel %0d MERGED %0d VETOED %0d, expected %0d %0d", name, channel,
               merged_seen[channel], vetoed_seen[channel], merged_model[channel],
               vetoed_model[channel]);
        errors++;
      end
    end
  endtask

  // Random opens, the partner of a paired channel often within the window
  task automatic run_case(input string name, input int veto_window, input logic discard,
                          input int unsigned percent, input int unsigned periods,
                          input int unsigned partners = 0, input int unsigned commits = 0);
    directed = 1'b0;
    random_gap_spread = 3;
    report_floor = veto_window > MinReportGap ? veto_window : MinReportGap;
    start_case(veto_window, discard);
    open_percent = percent;
    partner_percent = partners;
    random_commit_percent = commits;
    rst_n = 1'b1;
    repeat (periods * 4) @(negedge clk);
    finish_case(name);
  endtask

  // Two events of every non-CPD channel, the second opening `gap` periods after
  // the first one's report (R = q + 48). The CPD opens either with the second
  // event or two periods before the first, and each event must keep the verdict of
  // its own window.
  task automatic run_reopen_case(input int gap, input logic cpd_with_second);
    localparam int FirstOpen = 20;
    localparam int ReportGap = 48;
    int second_open;
    int cpd_period;
    int checked_before;
    string name;
    name = $sformatf("reopen gap %0d", gap);
    directed = 1'b1;
    random_gap_spread = 0;
    report_floor = ReportGap;
    start_case(2, 1'b0);
    second_open = FirstOpen + ReportGap + gap;
    cpd_period  = cpd_with_second ? second_open : FirstOpen - 2;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel == CpdChannel) begin
        planned[channel].push_back('{cpd_period, 0, NoSaturation, NoSaturation, 1'b0});
      end else begin
        planned[channel].push_back('{FirstOpen, FirstOpen + ReportGap, NoSaturation, NoSaturation,
                                   1'b0});
        planned[channel].push_back('{second_open, second_open + ReportGap, NoSaturation,
                                   NoSaturation, 1'b0});
      end
    end
    checked_before = int'(events);
    rst_n = 1'b1;
    repeat ((second_open + 1) * 4) @(negedge clk);
    finish_case(name);

    if (int'(events) - checked_before != 2 * (NUM_CHANNELS - 1)) begin
      $error("%s: %0d reports checked, expected %0d", name, int'(events) - checked_before,
             2 * (NUM_CHANNELS - 1));
      errors++;
    end
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      if (channel == CpdChannel) continue;
      if (!seen_veto.exists(
              event_key(channel, FirstOpen)
          ) || !seen_veto.exists(
              event_key(channel, second_open)
          )) begin
        $error("%s: channel %0d lost a report", name, channel);
        errors++;
      end else if (seen_veto[event_key(
              channel, FirstOpen
          )] != !cpd_with_second || seen_veto[event_key(
              channel, second_open
          )] != cpd_with_second) begin
        $error("%s, CPD at %0d: channel %0d flags %0d then %0d", name, cpd_period, channel,
               seen_veto[event_key(channel, FirstOpen)], seen_veto[event_key(channel, second_open
               )]);
        errors++;
      end
    end
  endtask

  // Directed pairing cases
  //
  // Each case names one pair, plans the two events and states which report goes on.
  // The model gives the flags and counts, and these checks pin the outcome itself.
  function automatic hdq_sys_cfg_t one_pair(hdq_sys_cfg_t sys, int high, int low, int window);
    sys.pairs = '0;
    sys.pairs[3] = '{enable: 1'b1, hi_gain: 4'(high), lo_gain: 4'(low)};
    sys.pair_window = 8'(window);
    return sys;
  endfunction

  function automatic event_plan_t plan(int open_period, int report_period,
                                       int saturated_from = NoSaturation,
                                       int saturated_until = NoSaturation, logic forced = 1'b0);
    return '{open_period, report_period, saturated_from, saturated_until, forced};
  endfunction

  task automatic expect_outcome(string name, int channel, int open_period, logic absorbed,
                                logic paired, logic gain_low);
    int key;
    key = event_key(channel, open_period);
    if (!seen_result.exists(key)) begin
      $error("%s: no result for channel %0d open %0d", name, channel, open_period);
      errors++;
    end else if (seen_result[key].absorbed != absorbed || seen_result[key].paired != paired ||
                 seen_result[key].gain_low != gain_low) begin
      $error("%s: channel %0d open %0d absorbed %0d paired %0d low %0d, expected %0d %0d %0d",
             name, channel, open_period, seen_result[key].absorbed, seen_result[key].paired,
             seen_result[key].gain_low, absorbed, paired, gain_low);
      errors++;
    end
  endtask

  // Runs two planned events of one pair, with an optional settings change
  task automatic run_pair_case(string name, int high, int low, int window, event_plan_t high_plan,
                               event_plan_t low_plan, int veto_window = 0, logic discard = 1'b0,
                               int change_period = -1, hdq_sys_cfg_t change = '0, int invalid = -1);
    directed = 1'b1;
    random_gap_spread = 0;
    report_floor = MinReportGap + PAIR_WINDOW_MAX;
    start_case(veto_window, discard);
    invalid_lane = invalid;
    cfg.sys = one_pair(cfg.sys, high, low, window);
    planned[high].push_back(high_plan);
    planned[low].push_back(low_plan);
    if (change_period >= 0) cfg_changes.push_back('{change_period, change});
    rst_n = 1'b1;
    repeat ((high_plan.report_period > low_plan.report_period ? high_plan.report_period
        : low_plan.report_period) * 4 + 8)
      @(negedge clk);
    finish_case(name);
  endtask

  task automatic directed_pairing();
    hdq_sys_cfg_t sys;
    int q;
    q = 10;

    // A tie: same report point and slot on two lanes, the high gain counts first
    run_pair_case("tie, in range", 1, 5, 4, plan(q, q + 20), plan(q, q + 20));
    expect_outcome("tie, in range", 1, q, 1'b0, 1'b1, 1'b0);
    expect_outcome("tie, in range", 5, q, 1'b1, 1'b0, 1'b0);
    run_pair_case("tie, saturated", 5, 1, 4, plan(q, q + 20, q + 3), plan(q, q + 20));
    expect_outcome("tie, saturated", 5, q, 1'b1, 1'b0, 1'b0);
    expect_outcome("tie, saturated", 1, q, 1'b0, 1'b1, 1'b1);

    // Both channels on one lane, one cycle apart in the same sample period
    run_pair_case("same lane, high first", 2, 3, 4, plan(q, q + 20), plan(q + 1, q + 20));
    expect_outcome("same lane, high first", 2, q, 1'b0, 1'b1, 1'b0);
    expect_outcome("same lane, high first", 3, q + 1, 1'b1, 1'b0, 1'b0);
    run_pair_case("same lane, low first", 3, 2, 4, plan(q, q + 20, q + 20), plan(q, q + 20));
    expect_outcome("same lane, low first", 2, q, 1'b0, 1'b1, 1'b1);
    expect_outcome("same lane, low first", 3, q, 1'b1, 1'b0, 1'b0);

    // Adjacent cycles across a period boundary: low gain in slot 3 at R, high in slot 0 at R + 1
    run_pair_case("adjacent cycles", 4, 7, 4, plan(q + 2, q + 21), plan(q, q + 20));
    expect_outcome("adjacent cycles", 4, q + 2, 1'b0, 1'b1, 1'b0);
    expect_outcome("adjacent cycles", 7, q, 1'b1, 1'b0, 1'b0);

    // Saturation of the high gain decided exactly at the low gain's report point
    run_pair_case("saturated at R1", 8, 9, 4, plan(q, q + 24, q + 20), plan(q + 1, q + 20));
    expect_outcome("saturated at R1", 9, q + 1, 1'b0, 1'b1, 1'b1);
    expect_outcome("saturated at R1", 8, q, 1'b1, 1'b0, 1'b0);
    run_pair_case("saturated at R1 + 1", 8, 9, 4, plan(q, q + 24, q + 21), plan(q + 1, q + 20));
    expect_outcome("saturated at R1 + 1", 9, q + 1, 1'b1, 1'b0, 1'b0);
    expect_outcome("saturated at R1 + 1", 8, q, 1'b0, 1'b1, 1'b0);
    run_pair_case("saturated before R1 only", 8, 9, 4, plan(q, q + 24, q + 5, q + 20), plan(
                  q + 1, q + 20));
    expect_outcome("saturated before R1 only", 8, q, 1'b0, 1'b1, 1'b0);
    run_pair_case("saturated until R1", 8, 9, 4, plan(q, q + 24, q + 5, q + 21), plan(q + 1, q + 20
                  ));
    expect_outcome("saturated until R1", 9, q + 1, 1'b0, 1'b1, 1'b1);
    // High gain first: its own class decides
    run_pair_case("high first, saturated", 12, 13, 4, plan(q, q + 20, q + 19), plan(q + 2, q + 30));
    expect_outcome("high first, saturated", 12, q, 1'b1, 1'b0, 1'b0);
    expect_outcome("high first, saturated", 13, q + 2, 1'b0, 1'b1, 1'b1);

    // Window edges, both orders
    for (int window = 0; window <= PAIR_WINDOW_MAX; window += 5) begin
      run_pair_case("window edge", 6, 10, window, plan(q, q + 40), plan(q + window, q + 40));
      expect_outcome("window edge", 6, q, 1'b0, 1'b1, 1'b0);
      expect_outcome("window edge", 10, q + window, 1'b1, 1'b0, 1'b0);
      run_pair_case("window edge + 1", 6, 10, window, plan(q, q + 40), plan(q + window + 1, q + 40
                    ));
      expect_outcome("window edge + 1", 6, q, 1'b0, 1'b0, 1'b0);
      expect_outcome("window edge + 1", 10, q + window + 1, 1'b0, 1'b0, 1'b0);
      run_pair_case("window edge, low first", 6, 10, window, plan(q + window, q + 40), plan(
                    q, q + 40));
      expect_outcome("window edge, low first", 10, q, 1'b1, 1'b0, 1'b0);
      run_pair_case("window edge + 1, low first", 6, 10, window, plan(q + window + 1, q + 40), plan(
                    q, q + 40));
      expect_outcome("window edge + 1, low first", 10, q, 1'b0, 1'b0, 1'b0);
    end

    // COMMIT mid-match: the pair is swapped and renamed after both opens, the match holds
    sys = one_pair(cfg.sys, 10, 11, 0);
    sys.pairs[0] = '{enable: 1'b1, hi_gain: 4'd12, lo_gain: 4'd6};
    run_pair_case("commit mid-match", 6, 10, 4, plan(q, q + 30, q + 10), plan(q + 2, q + 22), 0,
                  1'b0, q + 5, sys);
    expect_outcome("commit mid-match", 10, q + 2, 1'b0, 1'b1, 1'b1);
    expect_outcome("commit mid-match", 6, q, 1'b1, 1'b0, 1'b0);

    // A pair disabled mid-pulse, before the partner qualifies: both go alone
    sys = cfg.sys;
    sys.pairs = '0;
    run_pair_case("pair disabled mid-pulse", 6, 10, 8, plan(q, q + 30), plan(q + 4, q + 22), 0,
                  1'b0, q + 2, sys);
    expect_outcome("pair disabled mid-pulse", 6, q, 1'b0, 1'b0, 1'b0);
    expect_outcome("pair disabled mid-pulse", 10, q + 4, 1'b0, 1'b0, 1'b0);
    // Disabled after the match: the match holds
    run_pair_case("pair disabled after match", 6, 10, 8, plan(q, q + 30), plan(q + 4, q + 22), 0,
                  1'b0, q + 6, sys);
    expect_outcome("pair disabled after match", 10, q + 4, 1'b1, 1'b0, 1'b0);
    expect_outcome("pair disabled after match", 6, q, 1'b0, 1'b1, 1'b0);

    // Invalid samples of the high-gain lane at R1: its last valid sample decides
    invalid_from  = q + 18;
    invalid_until = q + 22;
    run_pair_case("invalid at R1", 8, 1, 4, plan(q, q + 24, q + 15, q + 19), plan(q, q + 20), 0,
                  1'b0, -1, '0, 2);
    expect_outcome("invalid at R1", 1, q, 1'b0, 1'b1, 1'b1);
    expect_outcome("invalid at R1", 8, q, 1'b1, 1'b0, 1'b0);
    run_pair_case("invalid at R1, unsaturated", 8, 1, 4, plan(q, q + 24, q + 18, q + 24), plan(
                  q, q + 20), 0, 1'b0, -1, '0, 2);
    expect_outcome("invalid at R1, unsaturated", 8, q, 1'b0, 1'b1, 1'b0);

    // A forced report before its partner qualifies goes out alone, and so does the partner
    run_pair_case("forced report", 6, 10, 8, plan(q, q + 2, NoSaturation, NoSaturation, 1'b1), plan(
                  q + 4, q + 22));
    expect_outcome("forced report", 6, q, 1'b0, 1'b0, 1'b0);
    expect_outcome("forced report", 10, q + 4, 1'b0, 1'b0, 1'b0);
    // A forced report with its report point one sample before the partner's qualification
    // enters in the very cycle of the match and goes out alone; at the same sample it is
    // matched
    run_pair_case("forced report before the partner", 7, 9, 8, plan(
                  q, q + 2, NoSaturation, NoSaturation, 1'b1), plan(q + 3, q + 22));
    expect_outcome("forced report before the partner", 7, q, 1'b0, 1'b0, 1'b0);
    expect_outcome("forced report before the partner", 9, q + 3, 1'b0, 1'b0, 1'b0);
    run_pair_case("forced report with the partner", 4, 9, 8, plan(
                  q, q + 3, NoSaturation, NoSaturation, 1'b1), plan(q + 3, q + 22));
    expect_outcome("forced report with the partner", 4, q, 1'b0, 1'b1, 1'b0);
    expect_outcome("forced report with the partner", 9, q + 3, 1'b1, 1'b0, 1'b0);

    // Invalid samples of every lane between two opens still count in the window
    invalid_from  = q + 1;
    invalid_until = q + 7;
    run_pair_case("window over invalid samples", 6, 10, 4, plan(q, q + 40), plan(q + 8, q + 40), 0,
                  1'b0, -1, '0, NUM_LANES);
    expect_outcome("window over invalid samples", 10, q + 8, 1'b0, 1'b0, 1'b0);

    // The veto window also counts invalid samples: a CPD open 7 samples before an event
    // with VETO_WINDOW 4, and 8 before one with VETO_WINDOW 8, every lane invalid between
    directed = 1'b1;
    random_gap_spread = 0;
    report_floor = MinReportGap;
    start_case(4, 1'b0);
    cfg.sys.pairs = '0;
    cfg.ch[2].veto_window = 10'd8;
    invalid_lane = NUM_LANES;
    invalid_from = q + 1;
    invalid_until = q + 7;
    planned[CpdChannel].push_back(plan(q, 0));
    planned[1].push_back(plan(q + 7, q + 30));
    planned[2].push_back(plan(q + 8, q + 30));
    rst_n = 1'b1;
    repeat ((q + 32) * 4) @(negedge clk);
    finish_case("veto over invalid samples");
    if (!seen_veto.exists(
            event_key(1, q + 7)
        ) || !seen_veto.exists(
            event_key(2, q + 8)
        ) || seen_veto[event_key(
            1, q+7
        )] != 1'b0 || seen_veto[event_key(
            2, q+8
        )] != 1'b1) begin
      $error("veto over invalid samples: verdicts wrong or missing");
      errors++;
    end

    // A forced report counts the CPD opens up to its report point, on every slot
    for (int after = 0; after < 2; after++) begin
      directed = 1'b1;
      random_gap_spread = 0;
      report_floor = MinReportGap;
      start_case(8, 1'b0);
      cfg.sys.pairs = '0;
      for (int channel = 1; channel <= 4; channel++) begin
        planned[channel].push_back(plan(q, q + 3, NoSaturation, NoSaturation, 1'b1));
      end
      planned[CpdChannel].push_back(plan(q + 3 + after, 0));
      rst_n = 1'b1;
      repeat ((q + 32) * 4) @(negedge clk);
      finish_case("veto of a forced report");
      for (int channel = 1; channel <= 4; channel++) begin
        if (!seen_veto.exists(
                event_key(channel, q)
            ) || seen_veto[event_key(
                channel, q
            )] != (after == 0)) begin
          $error("veto of a forced report, CPD at R + %0d: channel %0d verdict wrong or missing",
                 after, channel);
          errors++;
        end
      end
    end

    // Veto with pairing: the low gain alone is in a CPD window, the kept high gain is not
    // vetoed and neither counts in VETOED; then both vetoed, flagged and discarded
    for (int discard = 0; discard < 2; discard++) begin
      directed = 1'b1;
      random_gap_spread = 0;
      report_floor = MinReportGap;
      start_case(0, 1'(discard));
      cfg.sys = one_pair(cfg.sys, 1, 2, 4);
      cfg.ch[2].veto_window = 10'd6;
      planned[1].push_back(plan(q, q + 30));
      planned[2].push_back(plan(q + 1, q + 30));
      planned[CpdChannel].push_back(plan(q + 6, 0));
      rst_n = 1'b1;
      repeat ((q + 32) * 4) @(negedge clk);
      finish_case("veto of the absorbed gain");
      expect_outcome("veto of the absorbed gain", 1, q, 1'b0, 1'b1, 1'b0);
      if (vetoed_seen[1] != 0 || vetoed_seen[2] != 0 || merged_seen[2] != 1) begin
        $error("veto of the absorbed gain: VETOED %0d %0d MERGED(2) %0d", vetoed_seen[1],
               vetoed_seen[2], merged_seen[2]);
        errors++;
      end

      start_case(3, 1'(discard));
      cfg.sys = one_pair(cfg.sys, 1, 2, 4);
      planned[1].push_back(plan(q, q + 30, q + 2));
      planned[2].push_back(plan(q + 1, q + 30));
      planned[CpdChannel].push_back(plan(q + 1, 0));
      rst_n = 1'b1;
      repeat ((q + 32) * 4) @(negedge clk);
      finish_case("veto of the kept gain");
      expect_outcome("veto of the kept gain", 2, q + 1, 1'b0, 1'b1, 1'b1);
      if (vetoed_seen[2] != 1 || vetoed_seen[1] != 0 || merged_seen[1] != 1) begin
        $error("veto of the kept gain, discard %0d: VETOED %0d %0d MERGED(1) %0d", discard,
               vetoed_seen[1], vetoed_seen[2], merged_seen[1]);
        errors++;
      end
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cfg = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel] = CH_CFG_RESET;
    end
    cfg.sys = SYS_CFG_RESET;

    cfg.sys.cpd_mask = 16'h8000;
    for (int gap = 1; gap <= 3; gap++) begin
      run_reopen_case(gap, 1'b1);
      run_reopen_case(gap, 1'b0);
    end

    directed_pairing();

    cfg.sys.cpd_mask = 16'h8001;
    cfg.sys.pairs = '0;
    run_case("veto window 0", 0, 1'b0, 20, 3000);
    run_case("veto window 16", 16, 1'b0, 10, 3000);
    run_case("veto window 2", 2, 1'b0, 30, 3000);
    run_case("veto window 100, discard", 100, 1'b1, 2, 4000);
    cfg.sys.cpd_mask  = 16'h0420;
    cfg.ch[10].enable = 1'b0;
    run_case("veto window 1023", 1023, 1'b0, 1, 6000);
    run_case("veto window 5, discard", 5, 1'b1, 30, 3000);

    // Random pairing with settings changes
    cfg.sys.cpd_mask = 16'h8000;
    cfg.ch[10].enable = 1'b1;
    cfg.sys = random_pairs(cfg.sys);
    run_case("pairs, flag", 3, 1'b0, 15, 6000, 70, 20);
    cfg.sys = random_pairs(cfg.sys);
    run_case("pairs, discard", 8, 1'b1, 15, 6000, 70, 20);
    cfg.sys = random_pairs(cfg.sys);
    cfg.sys.pair_window = 8'(PAIR_WINDOW_MAX);
    run_case("pairs, steady", 0, 1'b0, 25, 6000, 90, 0);

    $display("events %0d vetoed %0d discarded %0d quick reopens %0d", events, vetoes, discards,
             quick_reopens);
    $display("pulses_matched %0d low gain kept %0d ties %0d vetoed kept reports %0d",
             pulses_matched, low_kept, ties, vetoed_kept);
    if (vetoes == 0 || vetoes == events || discards == 0 || quick_reopens == 0 || pulses_matched < 100
        || low_kept == 0 || ties == 0 || vetoed_kept == 0) begin
      $error("veto or pairing cases not exercised");
      errors++;
    end
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #20ms;
    $fatal(1, "watchdog");
  end
endmodule
