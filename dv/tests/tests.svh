// Test procedures, selected by +test

localparam longint FirstTrafficSample = 4000;
localparam longint SamplesPerMs = 112_500;

`include "veto_common.svh"
`include "normal_each_channel.svh"
`include "frame_lock_phase.svh"
`include "deadtime_extend.svh"
`include "forced_close.svh"
`include "commit_mid_pulse.svh"
`include "threshold_commit_mid_pulse.svh"
`include "commit_stuck_channel.svh"
`include "deadtime_pileup.svh"
`include "reset_mid_traffic.svh"
`include "apb_first_cycle_after_reset.svh"
`include "register_access.svh"
`include "time_rollover_pps_event.svh"
`include "time_now_read_phases.svh"
`include "pps_fraction_phases.svh"
`include "utc_capture.svh"
`include "time_fifo_full.svh"
`include "group_read_under_traffic.svh"
`include "veto_before.svh"
`include "veto_after.svh"
`include "veto_long_event.svh"
`include "flare_200k.svh"
`include "pileup_132k.svh"
`include "fairness_quarter.svh"
`include "sink_stall_eng_period.svh"
`include "sat_in_holdoff.svh"
`include "highgain_sat_lowgain_ok.svh"
`include "flush_under_traffic.svh"
`include "realign_skew_change.svh"
`include "realign_common.svh"
`include "realign_utc_phases.svh"
`include "snap_realign_short_period.svh"
`include "realign_pileup_rearm.svh"
`include "gap_energy.svh"
`include "reset_loses_events.svh"
`include "acq_disable_open_event.svh"
`include "eng_period_change.svh"
`include "pattern_error_count.svh"
`include "inverted_trimmed_inputs.svh"
`include "budget_burst_cap.svh"
`include "commit_during_pending_report.svh"
`include "veto_mask_change.svh"
`include "veto_quick_reopen.svh"
`include "commit_forced_report.svh"
`include "ecc_errors_under_traffic.svh"
`include "config_upset_under_traffic.svh"
`include "commit_forced_report_energy.svh"
`include "commit_forced_pileup.svh"
`include "commit_forced_restart.svh"
`include "commit_restart_at_settle.svh"
`include "commit_restart_at_reacquisition.svh"
`include "time_set_block_start.svh"
`include "pair_common.svh"
`include "pair_tie_same_cycle.svh"
`include "pair_unmatched_window_edge.svh"
`include "pair_commit_mid_pulse.svh"
`include "pair_veto.svh"
`include "pair_partner_lost.svh"
`include "pair_flare.svh"
`include "pair_flare_commits.svh"
`include "cfd_subsample.svh"
`include "cfd_settings_commit.svh"
`include "cfd_no_crossing.svh"
`include "cfd_reference_shape.svh"
`include "admission_full_buffer.svh"
`include "time_packets_backpressure.svh"
`include "flags_each_class.svh"
`include "budget_zero_mid_packet.svh"
`include "spectra_common.svh"
`include "spectra_line.svh"
`include "spectra_flare.svh"
`include "spectra_swap_boundary.svh"
`include "spectra_commit_mid_integration.svh"
`include "spectra_sink_stall.svh"
`include "spectra_sink_stall_short.svh"
`include "spectra_ecc.svh"
`include "spectra_enable_disable.svh"
`include "spectra_enable_toggle.svh"
`include "spectra_ecc_corners.svh"
`include "spectra_reset_mid_readout.svh"
`include "spectra_live_boundary.svh"
`include "spectra_time_set.svh"
`include "spectra_realign_moved_grid.svh"
`include "spectra_acq_disable.svh"
`include "spectra_flush.svh"
`include "burst_packet_fifo_full.svh"
`include "snap_common.svh"
`include "snap_force_raw.svh"
`include "snap_open_each_tap.svh"
`include "snap_rise_qual_255.svh"
`include "snap_continuous_flare.svh"
`include "snap_abort_during_readout.svh"
`include "snap_refused_commits.svh"
`include "snap_commit_mid_record.svh"
`include "snap_time_set_realign.svh"
`include "snap_budget_zero_mid_packet.svh"
`include "snap_ecc.svh"
`include "snap_reset_mid_readout.svh"
`include "snap_arm_twice.svh"
`include "snap_prescale_change.svh"
`include "snap_cut_period_arm.svh"
`include "snap_rearm_settings.svh"

// Each test runs in its own process, which keeps every procedure a separate
// function in the C++ model of the testbench. The short variants run the same
// procedures on shorter stimulus.
bit test_started;
bit test_claimed;

`define HDQ_TEST(NAME, PROCEDURE) \
  initial begin \
    wait (test_started); \
    if (test_name == `"NAME`") begin \
      test_claimed = 1'b1; \
      test_``PROCEDURE(); \
      finish_test(); \
    end \
  end

`HDQ_TEST(normal_each_channel, normal_each_channel)
`HDQ_TEST(frame_lock_phase, frame_lock_phase)
`HDQ_TEST(deadtime_extend, deadtime_extend)
`HDQ_TEST(forced_close, forced_close)
`HDQ_TEST(commit_mid_pulse, commit_mid_pulse)
`HDQ_TEST(threshold_commit_mid_pulse, threshold_commit_mid_pulse)
`HDQ_TEST(commit_stuck_channel, commit_stuck_channel)
`HDQ_TEST(deadtime_pileup, deadtime_pileup)
`HDQ_TEST(reset_mid_traffic, reset_mid_traffic)
`HDQ_TEST(apb_first_cycle_after_reset, apb_first_cycle_after_reset)
`HDQ_TEST(register_access, register_access)
`HDQ_TEST(time_rollover_pps_event, time_rollover_pps_event)
`HDQ_TEST(time_now_read_phases, time_now_read_phases)
`HDQ_TEST(pps_fraction_phases, pps_fraction_phases)
`HDQ_TEST(utc_capture, utc_capture)
`HDQ_TEST(time_fifo_full, time_fifo_full)
`HDQ_TEST(group_read_under_traffic, group_read_under_traffic)
`HDQ_TEST(veto_before, veto_before)
`HDQ_TEST(veto_after, veto_after)
`HDQ_TEST(veto_long_event, veto_long_event)
`HDQ_TEST(flare_200k, flare_200k)
`HDQ_TEST(flare_200k_short, flare_200k)
`HDQ_TEST(pileup_132k, pileup_132k)
`HDQ_TEST(pileup_132k_short, pileup_132k)
`HDQ_TEST(fairness_quarter, fairness_quarter)
`HDQ_TEST(fairness_quarter_short, fairness_quarter)
`HDQ_TEST(sink_stall_eng_period, sink_stall_eng_period)
`HDQ_TEST(sat_in_holdoff, sat_in_holdoff)
`HDQ_TEST(highgain_sat_lowgain_ok, highgain_sat_lowgain_ok)
`HDQ_TEST(flush_under_traffic, flush_under_traffic)
`HDQ_TEST(realign_skew_change, realign_skew_change)
`HDQ_TEST(realign_utc_phases, realign_utc_phases)
`HDQ_TEST(realign_same_cycle_lock, realign_utc_phases)
`HDQ_TEST(realign_next_cycle_lock, realign_utc_phases)
`HDQ_TEST(snap_realign_short_period, snap_realign_short_period)
`HDQ_TEST(realign_pileup_rearm, realign_pileup_rearm)
`HDQ_TEST(gap_energy, gap_energy)
`HDQ_TEST(reset_loses_events, reset_loses_events)
`HDQ_TEST(acq_disable_open_event, acq_disable_open_event)
`HDQ_TEST(eng_period_change, eng_period_change)
`HDQ_TEST(pattern_error_count, pattern_error_count)
`HDQ_TEST(inverted_trimmed_inputs, inverted_trimmed_inputs)
`HDQ_TEST(budget_burst_cap, budget_burst_cap)
`HDQ_TEST(commit_during_pending_report, commit_during_pending_report)
`HDQ_TEST(veto_mask_change, veto_mask_change)
`HDQ_TEST(veto_quick_reopen, veto_quick_reopen)
`HDQ_TEST(commit_forced_report, commit_forced_report)
`HDQ_TEST(ecc_errors_under_traffic, ecc_errors_under_traffic)
`HDQ_TEST(config_upset_under_traffic, config_upset_under_traffic)
`HDQ_TEST(commit_forced_report_energy, commit_forced_report_energy)
`HDQ_TEST(commit_forced_pileup, commit_forced_pileup)
`HDQ_TEST(commit_forced_restart, commit_forced_restart)
`HDQ_TEST(commit_restart_at_settle, commit_restart_at_settle)
`HDQ_TEST(commit_restart_at_reacquisition, commit_restart_at_reacquisition)
`HDQ_TEST(time_set_block_start, time_set_block_start)
`HDQ_TEST(pair_tie_same_cycle, pair_tie_same_cycle)
`HDQ_TEST(pair_unmatched_window_edge, pair_unmatched_window_edge)
`HDQ_TEST(pair_commit_mid_pulse, pair_commit_mid_pulse)
`HDQ_TEST(pair_veto, pair_veto)
`HDQ_TEST(pair_partner_lost, pair_partner_lost)
`HDQ_TEST(pair_flare, pair_flare)
`HDQ_TEST(pair_flare_commits, pair_flare_commits)
`HDQ_TEST(cfd_subsample, cfd_subsample)
`HDQ_TEST(cfd_subsample_noisy, cfd_subsample)
`HDQ_TEST(cfd_subsample_tuned, cfd_subsample)
`HDQ_TEST(cfd_settings_commit, cfd_settings_commit)
`HDQ_TEST(cfd_no_crossing, cfd_no_crossing)
`HDQ_TEST(cfd_reference_shape, cfd_reference_shape)
`HDQ_TEST(cfd_reference_shape_tuned, cfd_reference_shape)
`HDQ_TEST(time_packets_backpressure, time_packets_backpressure)
`HDQ_TEST(flags_each_class, flags_each_class)
`HDQ_TEST(admission_full_buffer, admission_full_buffer)
`HDQ_TEST(budget_zero_mid_packet, budget_zero_mid_packet)
`HDQ_TEST(spectra_line, spectra_line)
`HDQ_TEST(spectra_flare, spectra_flare)
`HDQ_TEST(spectra_swap_boundary, spectra_swap_boundary)
`HDQ_TEST(spectra_commit_mid_integration, spectra_commit_mid_integration)
`HDQ_TEST(spectra_sink_stall, spectra_sink_stall)
`HDQ_TEST(spectra_sink_stall_short, spectra_sink_stall_short)
`HDQ_TEST(spectra_ecc, spectra_ecc)
`HDQ_TEST(spectra_enable_disable, spectra_enable_disable)
`HDQ_TEST(spectra_enable_toggle, spectra_enable_toggle)
`HDQ_TEST(spectra_ecc_corners, spectra_ecc_corners)
`HDQ_TEST(spectra_reset_mid_readout, spectra_reset_mid_readout)
`HDQ_TEST(spectra_live_boundary, spectra_live_boundary)
`HDQ_TEST(spectra_time_set, spectra_time_set)
`HDQ_TEST(spectra_realign_moved_grid, spectra_realign_moved_grid)
`HDQ_TEST(spectra_acq_disable, spectra_acq_disable)
`HDQ_TEST(spectra_flush, spectra_flush)
`HDQ_TEST(fairness_quarter_spectra, fairness_quarter)
`HDQ_TEST(fairness_quarter_spectra_short, fairness_quarter)
`HDQ_TEST(flare_200k_spectra, flare_200k)
`HDQ_TEST(flare_200k_spectra_short, flare_200k)
`HDQ_TEST(burst_packet_fifo_full, burst_packet_fifo_full)
`HDQ_TEST(snap_force_raw, snap_force_raw)
`HDQ_TEST(snap_open_each_tap, snap_open_each_tap)
`HDQ_TEST(snap_rise_qual_255, snap_rise_qual_255)
`HDQ_TEST(snap_continuous_flare, snap_continuous_flare)
`HDQ_TEST(snap_abort_during_readout, snap_abort_during_readout)
`HDQ_TEST(snap_refused_commits, snap_refused_commits)
`HDQ_TEST(snap_commit_mid_record, snap_commit_mid_record)
`HDQ_TEST(snap_time_set_realign, snap_time_set_realign)
`HDQ_TEST(snap_budget_zero_mid_packet, snap_budget_zero_mid_packet)
`HDQ_TEST(snap_ecc, snap_ecc)
`HDQ_TEST(snap_reset_mid_readout, snap_reset_mid_readout)
`HDQ_TEST(snap_arm_twice, snap_arm_twice)
`HDQ_TEST(snap_prescale_change, snap_prescale_change)
`HDQ_TEST(snap_cut_period_arm, snap_cut_period_arm)
`HDQ_TEST(snap_rearm_settings, snap_rearm_settings)
`HDQ_TEST(fairness_quarter_snapshots, fairness_quarter)

`undef HDQ_TEST

task automatic run_test(input string name);
  test_started = 1'b1;
  #1;
  if (!test_claimed) $fatal(1, "no test named %s", name);
  wait (0);
endtask
