// Burst trigger feed: every report that counts in FLUX, with its spectrum bin, and the live bit.
// A report is registered in its admission cycle, binned there with the active bin map of its
// channel, and shown at the port two cycles after admission. The live bit is the AND of the
// acquisition conditions, low for one cycle after each change of what the feed counts, and
// reaches the port two cycles after the cycle it describes.
module hdq_feed
  import hdq_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input hdq_report_t       [   NUM_LANES-1:0] report,
    input hdq_spec_bin_cfg_t [NUM_CHANNELS-1:0] bin_map,

    input logic                    acq_enable,
    input logic [   NUM_LANES-1:0] test_pattern,
    input logic [   NUM_LANES-1:0] lane_locked,
    input logic [   NUM_LANES-1:0] adc_valid,
    input logic [NUM_CHANNELS-1:0] settings_take,
    input logic                    feed_change,

    output hdq_burst_feed_t feed
);

  typedef struct packed {
    logic                    valid;
    logic [SLOT_WIDTH-1:0]   slot;
    logic                    veto;
    event_class_e            event_class;
    logic [ENERGY_WIDTH-1:0] energy;
  } admitted_t;

  // Reports in their admission cycle
  admitted_t [NUM_LANES-1:0] admitted;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admitted <= '0;
    end else begin
      for (int lane = 0; lane < NUM_LANES; lane++) begin
        admitted[lane] <= '{
            valid: report[lane].valid,
            slot: report[lane].event_data.channel[SLOT_WIDTH-1:0],
            veto: report[lane].event_data.flags.veto,
            event_class: report[lane].event_data.event_class,
            energy: report[lane].event_data.payload[ENERGY_WIDTH-1:0]
        };
      end
    end
  end

  // Bins, then the port register
  //
  // The bin stage carries one flag beside the bin, which the spectra use for the bank and
  // we use for the VETO flag.
  hdq_burst_feed_t feed_next;

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_lane
    hdq_spectra_bin u_bin (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (admitted[lane].valid),
        .in_slot  (admitted[lane].slot),
        .in_bank  (admitted[lane].veto),
        .in_class (admitted[lane].event_class),
        .in_energy(admitted[lane].energy),
        .in_map   (bin_map[lane*NUM_SLOTS+32'(admitted[lane].slot)]),
        .out_valid(feed_next.lane[lane].valid),
        .out_slot (feed_next.lane[lane].slot),
        .out_bank (feed_next.lane[lane].veto),
        .out_bin  (feed_next.lane[lane].bin)
    );
  end

  // Live conditions
  logic live_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_now <= 1'b0;
    end else begin
      live_now <= acq_enable && &lane_locked && &adc_valid && test_pattern == '0 &&
          settings_take == '0 && !feed_change;
    end
  end

  assign feed_next.live = live_now;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed <= '0;
    end else begin
      feed <= feed_next;
    end
  end

`ifndef SYNTHESIS
  // Cycles from the conditions to the live bit at the port
  localparam int unsigned LiveLatency = 2;

  // Bin of a report by the spectrum map rule, written out plainly
  function automatic logic [SPEC_BIN_WIDTH-1:0] expected_bin(input event_class_e event_class,
                                                             input logic [ENERGY_WIDTH-1:0] energy,
                                                             input hdq_spec_bin_cfg_t map);
    int unsigned value;
    if (event_class == CLASS_ULTRAWIDE) return SPEC_BIN_WIDTH'(SPEC_BINS - 2);
    if (event_class == CLASS_SATURATED) return SPEC_BIN_WIDTH'(SPEC_BINS - 1);
    if (energy < map.offset) return '0;
    value = 32'(energy - map.offset) >> map.shift;
    if (value >= SPEC_BINS - 4) return SPEC_BIN_WIDTH'(SPEC_BINS - 3);
    return SPEC_BIN_WIDTH'(value + 1);
  endfunction

  // Reports and bin maps as they were at admission
  localparam int unsigned ReportDelay = BURST_FEED_LATENCY + 1;

  hdq_report_t       [   NUM_LANES-1:0] report_then[       ReportDelay];
  hdq_spec_bin_cfg_t [NUM_CHANNELS-1:0] map_then   [BURST_FEED_LATENCY];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int stage = 0; stage < ReportDelay; stage++) begin
        report_then[stage] <= '0;
      end
      for (int stage = 0; stage < BURST_FEED_LATENCY; stage++) begin
        map_then[stage] <= '0;
      end
    end else begin
      report_then[0] <= report;
      map_then[0]    <= bin_map;
      for (int stage = 1; stage < ReportDelay; stage++) begin
        report_then[stage] <= report_then[stage-1];
      end
      for (int stage = 1; stage < BURST_FEED_LATENCY; stage++) begin
        map_then[stage] <= map_then[stage-1];
      end
    end
  end

  for (genvar lane = 0; lane < NUM_LANES; lane++) begin : g_assert
    // The early mark of a report plays no part in the feed
    /* verilator lint_off UNUSEDSIGNAL */
    hdq_report_t                     source;
    /* verilator lint_on UNUSEDSIGNAL */
    logic        [CHANNEL_WIDTH-1:0] channel;

    assign source  = report_then[ReportDelay-1][lane];
    assign channel = source.event_data.channel;

    a_entry_of_report :
    assert property (@(posedge clk) disable iff (!rst_n) feed.lane[lane].valid == source.valid)
    else $error("hdq_feed: lane %0d entry without a report, or a report without an entry", lane);

    logic [SPEC_BIN_WIDTH-1:0] bin;

    assign bin = expected_bin(
        source.event_data.event_class,
        source.event_data.payload[ENERGY_WIDTH-1:0],
        map_then[BURST_FEED_LATENCY-1][channel]
    );

    a_entry_fields :
    assert property (@(posedge clk) disable iff (!rst_n)
        feed.lane[lane].valid |-> feed.lane[lane].slot == channel[SLOT_WIDTH-1:0]
          && feed.lane[lane].veto == source.event_data.flags.veto && feed.lane[lane].bin == bin)
    else $error("hdq_feed: lane %0d entry differs from its report of channel %0d", lane, channel);
  end

  a_live_cleared_by_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      settings_take != '0 || feed_change |-> ##LiveLatency !feed.live)
  else $error("hdq_feed: live stayed high over a change of what the feed counts");
`endif

endmodule
