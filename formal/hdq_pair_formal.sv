// Proof harness of the pairing stage: every match passes one report and absorbs the other
module hdq_pair_formal
  import hdq_pkg::*;
#(
    // Largest PAIR_WINDOW drawn, and the shortest gap in samples from an open to its
    // unforced report, which the report point keeps above the window
    parameter int unsigned WINDOW_MAX = PAIR_WINDOW_MAX,
    parameter int unsigned REPORT_GAP = WINDOW_MAX + 1,
    // The stage's delay line, and the largest VETO_WINDOW drawn
    parameter int unsigned REPORT_DELAY = VETO_REPORT_DELAY,
    parameter int unsigned VETO_WINDOW_MAX = 3
) (
    input logic clk,
    input logic rst_n,

    // Per proof channel, taken in the channel's own slot
    input logic [3:0] open_in,
    input logic [3:0] report_in,
    input logic [3:0] forced_in,
    input logic [3:0] saturated_in,
    input logic       cpd_open_in,

    // Two pairs over the proof channels, as indices into them, and the window
    input logic [1:0]      pair_enable,
    input logic [1:0][1:0] pair_high,
    input logic [1:0][1:0] pair_low,
    input logic [3:0]      pair_window,
    input logic            veto_discard,
    input logic [1:0]      veto_window
);

  // Two channels on lane 0 and two on lane 1, in slots 0 and 3, so reports can tie,
  // share a lane, follow in the next cycle across a period, or enter in the cycle of a match
  localparam int unsigned ProofChannels = 4;
  localparam logic [ProofChannels-1:0][CHANNEL_WIDTH-1:0] Channel = {4'd7, 4'd4, 4'd3, 4'd0};
  localparam logic [CHANNEL_WIDTH-1:0] CpdChannel = 4'd15;
  localparam int unsigned AgeWidth = 5;
  localparam int unsigned ExitDelay = REPORT_DELAY + 1;

  typedef logic [$clog2(ProofChannels)-1:0] proof_index_t;

`ifdef FORMAL
  // Reset in the first cycle only
  logic started;
  initial started = 1'b0;
  always_ff @(posedge clk) started <= 1'b1;
  always_comb begin
    assume (started == rst_n);
  end
`endif

  // Settings: any legal pair set, changed in any cycle
  hdq_cfg_t       cfg;
  logic           veto_discard_last;
  logic     [1:0] veto_window_last;

  always_ff @(posedge clk) begin
    veto_discard_last <= veto_discard;
    veto_window_last  <= veto_window;
  end

  always_comb begin
    cfg = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      cfg.ch[channel] = CH_CFG_RESET;
      cfg.ch[channel].veto_window = VETO_WINDOW_WIDTH'(veto_window) & VETO_WINDOW_WIDTH'(VETO_WINDOW_MAX);
    end
    cfg.sys = SYS_CFG_RESET;
    cfg.sys.cpd_mask = NUM_CHANNELS'(1) << CpdChannel;
    cfg.sys.veto_discard = veto_discard;
    cfg.sys.pair_window = PAIR_WINDOW_WIDTH'(pair_window);
    for (int pair = 0; pair < 2; pair++) begin
      cfg.sys.pairs[pair] = '{
          enable: pair_enable[pair],
          hi_gain: Channel[pair_high[pair]],
          lo_gain: Channel[pair_low[pair]]
      };
    end
  end

  m_pairs_legal :
  assume property (@(posedge clk) disable iff (!rst_n)
      (!pair_enable[0] || pair_high[0] != pair_low[0])
      && (!pair_enable[1] || pair_high[1] != pair_low[1])
      && (pair_enable != 2'b11 || (pair_high[0] != pair_high[1] && pair_high[0] != pair_low[1]
        && pair_low[0] != pair_high[1] && pair_low[0] != pair_low[1])));
  m_window_legal :
  assume property (@(posedge clk) disable iff (!rst_n) 32'(pair_window) <= WINDOW_MAX);
  m_veto_held :
  assume property (@(posedge clk) disable iff (!rst_n)
      veto_discard == veto_discard_last && veto_window == veto_window_last);

  // Slots in order, one a cycle, and a sample count that steps after slot 3
  logic [ SLOT_WIDTH-1:0] slot;
  logic [INDEX_WIDTH-1:0] sample;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot   <= '0;
      sample <= '0;
    end else begin
      slot <= slot + 1'b1;
      if (slot == SLOT_WIDTH'(NUM_SLOTS - 1)) begin
        sample <= sample + 1'b1;
      end
    end
  end

  // Events of the proof channels: an open, then a report at least REPORT_GAP samples
  // later (any later sample when forced), then maybe the next open. The age is the
  // samples since the open as the channel's slot comes round.
  logic [ProofChannels-1:0]               in_slot;
  logic [ProofChannels-1:0]               opening;
  logic [ProofChannels-1:0]               reporting;
  logic [ProofChannels-1:0]               pending;
  logic [ProofChannels-1:0][AgeWidth-1:0] age;

  always_comb begin
    for (int index = 0; index < ProofChannels; index++) begin
      in_slot[index] = slot == Channel[index][SLOT_WIDTH-1:0];
      reporting[index] = in_slot[index] && pending[index] && report_in[index]
          && (32'(age[index]) >= REPORT_GAP || forced_in[index]);
      opening[index] = in_slot[index] && !pending[index] && open_in[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending <= '0;
      age     <= '0;
    end else begin
      for (int index = 0; index < ProofChannels; index++) begin
        if (opening[index]) begin
          pending[index] <= 1'b1;
          age[index]     <= AgeWidth'(1);
        end else if (reporting[index]) begin
          pending[index] <= 1'b0;
        end else if (in_slot[index] && age[index] != '1) begin
          age[index] <= age[index] + 1'b1;
        end
      end
    end
  end

  // Statuses of every lane, valid in every cycle, and reports five cycles after their status
  hdq_ch_status_t [NUM_LANES-1:0] lane_status;
  hdq_report_t    [NUM_LANES-1:0] report_now;
  hdq_report_t    [STATUS_TO_REPORT-1:0][NUM_LANES-1:0] report_line;
  hdq_report_t    [NUM_LANES-1:0] lane_report;

  always_comb begin
    lane_status = '0;
    report_now  = '0;
    for (int lane = 0; lane < NUM_LANES; lane++) begin
      lane_status[lane].valid = 1'b1;
      lane_status[lane].slot  = slot;
      lane_status[lane].index = sample;
    end
    for (int index = 0; index < ProofChannels; index++) begin
      if (in_slot[index]) begin
        lane_status[Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].event_saturated =
            (pending[index] || opening[index]) && saturated_in[index];
        lane_status[Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].schmitt_open = opening[index];
        lane_status[Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].event_open = opening[index];
      end
      if (reporting[index]) begin
        report_now[Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]] = '{
            valid: 1'b1,
            early: forced_in[index],
            event_data: '{
                channel: Channel[index],
                event_class: saturated_in[index] ? CLASS_SATURATED : CLASS_NORMAL,
                flags: '{forced_close: forced_in[index], default: 1'b0},
                default: '0
            }
        };
      end
    end
    if (slot == CpdChannel[SLOT_WIDTH-1:0]) begin
      lane_status[CpdChannel[CHANNEL_WIDTH-1:SLOT_WIDTH]].schmitt_open = cpd_open_in;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      report_line <= '0;
    end else begin
      report_line[0] <= report_now;
      for (int stage = 1; stage < STATUS_TO_REPORT; stage++) begin
        report_line[stage] <= report_line[stage-1];
      end
    end
  end

  assign lane_report = report_line[STATUS_TO_REPORT-1];

  hdq_report_t [NUM_LANES-1:0] admit_report;
  logic [NUM_CHANNELS-1:0] merged_inc;
  logic [NUM_CHANNELS-1:0] vetoed_inc;

  hdq_pairveto #(
      .REPORT_DELAY(REPORT_DELAY)
  ) u_pairveto (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .lane_report (lane_report),
      .lane_status (lane_status),
      .admit_report(admit_report),
      .merged_inc  (merged_inc),
      .vetoed_inc  (vetoed_inc)
  );

  // A channel's event is still due while it awaits its report or the report is on its way
  logic [ProofChannels-1:0] due;

  always_comb begin
    for (int index = 0; index < ProofChannels; index++) begin
      due[index] = pending[index];
      for (int stage = 0; stage < STATUS_TO_REPORT; stage++) begin
        if (report_line[stage][Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].valid
            && report_line[stage][Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].event_data.channel
              == Channel[index]) begin
          due[index] = 1'b1;
        end
      end
    end
  end

  // Reports of the proof channels as they enter, with the partner their record names
  logic         [ProofChannels-1:0] enter;
  logic         [ProofChannels-1:0] enter_kept;
  logic         [ProofChannels-1:0] enter_absorbed;
  proof_index_t [ProofChannels-1:0] enter_partner;
  proof_index_t [ProofChannels-1:0] record_partner;

  always_comb begin
    for (int index = 0; index < ProofChannels; index++) begin
      logic [LANE_WIDTH-1:0]    lane;
      logic [CHANNEL_WIDTH-1:0] partner;
      lane = Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH];
      enter[index] = lane_report[lane].valid
          && lane_report[lane].event_data.channel == Channel[index];
      enter_kept[index] = enter[index] && u_pairveto.pair_verdict[lane].paired;
      enter_absorbed[index] = enter[index] && u_pairveto.pair_verdict[lane].absorb;
      partner = u_pairveto.u_pair.record[Channel[index]].partner;
      record_partner[index] = '0;
      for (int other = 0; other < ProofChannels; other++) begin
        if (Channel[other] == partner) record_partner[index] = proof_index_t'(other);
      end
      enter_partner[index] = record_partner[index];
    end
  end

  // What each channel's next report owes to a match whose first report has entered
  logic [ProofChannels-1:0] owe_kept;
  logic [ProofChannels-1:0] owe_absorbed;
  logic [ProofChannels-1:0] first;

  always_comb begin
    for (int index = 0; index < ProofChannels; index++) begin
      first[index] = (enter_kept[index] || enter_absorbed[index]) && !owe_kept[index]
          && !owe_absorbed[index];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owe_kept     <= '0;
      owe_absorbed <= '0;
    end else begin
      for (int index = 0; index < ProofChannels; index++) begin
        if (enter[index]) begin
          owe_kept[index]     <= 1'b0;
          owe_absorbed[index] <= 1'b0;
        end
      end
      for (int index = 0; index < ProofChannels; index++) begin
        if (first[index] && !enter[enter_partner[index]]) begin
          owe_kept[enter_partner[index]]     <= enter_absorbed[index];
          owe_absorbed[enter_partner[index]] <= enter_kept[index];
        end
      end
    end
  end

  // Each entered report at the stage's output, a fixed time later
  logic [    ExitDelay-1:0][ProofChannels-1:0] exit_line;
  logic [    ExitDelay-1:0][ProofChannels-1:0] exit_absorbed_line;
  logic [ProofChannels-1:0]                    exit_report;
  logic [ProofChannels-1:0]                    exit_absorbed;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exit_line          <= '0;
      exit_absorbed_line <= '0;
    end else begin
      exit_line[0]          <= enter;
      exit_absorbed_line[0] <= enter_absorbed;
      for (int stage = 1; stage < ExitDelay; stage++) begin
        exit_line[stage]          <= exit_line[stage-1];
        exit_absorbed_line[stage] <= exit_absorbed_line[stage-1];
      end
    end
  end

  assign exit_report   = exit_line[ExitDelay-1];
  assign exit_absorbed = exit_absorbed_line[ExitDelay-1];

  // Properties
  for (genvar index = 0; index < ProofChannels; index++) begin : g_channel
    localparam logic [LANE_WIDTH-1:0] Lane = Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH];
    localparam logic [CHANNEL_WIDTH-1:0] Self = Channel[index];

    // A report is kept or absorbed, never both
    a_one_outcome :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(enter_kept[index] && enter_absorbed[index]));

    // After an absorbed first report the partner's report goes on, after a kept one it is
    // absorbed, so a matched pulse is sent once
    a_owed_kept :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(enter[index] && owe_kept[index]) || enter_kept[index]);
    a_owed_absorbed :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(enter[index] && owe_absorbed[index]) || enter_absorbed[index]);

    // An undecided match has both events still due
    a_match_partner_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(u_pairveto.u_pair.record[Self].pending && u_pairveto.u_pair.record[Self].matched
          && !u_pairveto.u_pair.record[Self].decided) || due[index] && due[record_partner[index]]);

    // An absorbed first report leaves its kept partner still due
    a_absorbed_partner_due :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first[index] && enter_absorbed[index]) || due[enter_partner[index]]);

    // Two reports of one match in one cycle keep exactly one
    a_same_cycle :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(first[index] && enter[enter_partner[index]])
        || (enter_kept[enter_partner[index]] == enter_absorbed[index]
          && enter_absorbed[enter_partner[index]] == enter_kept[index]));

    // An absorbed report never reaches admission and counts in MERGED alone. Every
    // other report reaches admission, or is discarded by the veto and counted.
    a_absorbed_not_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !exit_absorbed[index] || (merged_inc[Self] && !vetoed_inc[Self]
          && !(admit_report[Lane].valid && admit_report[Lane].event_data.channel == Self)));
    a_kept_sent :
    assert property (@(posedge clk) disable iff (!rst_n)
        !exit_report[index] || exit_absorbed[index] || (!merged_inc[Self]
          && (admit_report[Lane].valid && admit_report[Lane].event_data.channel == Self
            || veto_discard && vetoed_inc[Self])));
  end

  // Reach: a tie, a kept low gain, an absorbed first report and a vetoed kept report
  logic [ProofChannels-1:0] tie;
  logic [ProofChannels-1:0] low_kept;

  always_comb begin
    for (int index = 0; index < ProofChannels; index++) begin
      tie[index] = first[index] && enter[enter_partner[index]];
      low_kept[index] = enter_kept[index]
          && u_pairveto.pair_verdict[Channel[index][CHANNEL_WIDTH-1:SLOT_WIDTH]].gain_low;
    end
  end

  c_tie :
  cover property (@(posedge clk) disable iff (!rst_n) |tie);
  c_low_kept :
  cover property (@(posedge clk) disable iff (!rst_n) |low_kept);
  c_absorbed_first :
  cover property (@(posedge clk) disable iff (!rst_n) |(first & enter_absorbed));
  c_vetoed_kept :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(exit_report & ~exit_absorbed) && |vetoed_inc);

endmodule
