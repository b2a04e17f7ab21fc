// Simulation sources of hdq_top, package first
rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_sync.sv
rtl/hdq_delay.sv
rtl/hdq_rst_sync.sv
rtl/hdq_lane_in.sv
rtl/hdq_frame_align.sv
rtl/hdq_baseline.sv
rtl/hdq_shaper.sv
rtl/hdq_shaper_delay.sv
rtl/hdq_shaper_fast.sv
rtl/hdq_trigger.sv
rtl/hdq_cfd_divide.sv
rtl/hdq_cfd.sv
rtl/hdq_pulse.sv
rtl/hdq_lane_tap.sv
rtl/hdq_lane.sv
rtl/hdq_pair.sv
rtl/hdq_pairveto.sv
rtl/hdq_timebase.sv
rtl/hdq_rates.sv
rtl/hdq_evbuf.sv
rtl/hdq_sched.sv
rtl/hdq_sched_admit.sv
rtl/hdq_sched_fifo.sv
rtl/hdq_sched_poll.sv
rtl/hdq_sched_credit.sv
rtl/hdq_ctrl.sv
rtl/hdq_ctrl_config.sv
rtl/hdq_ctrl_tmr.sv
rtl/hdq_ctrl_irq.sv
rtl/hdq_ctrl_scrub.sv
rtl/hdq_ctrl_apb.sv
rtl/hdq_secded_dec.sv
rtl/hdq_secded_enc.sv
rtl/hdq_spectra_bin.sv
rtl/hdq_spectra_decode.sv
rtl/hdq_spectra_lane.sv
rtl/hdq_spectra_readout.sv
rtl/hdq_spectra.sv
rtl/hdq_snap_capture.sv
rtl/hdq_snap_flag.sv
rtl/hdq_snap_window.sv
rtl/hdq_snap_decide.sv
rtl/hdq_snap_record.sv
rtl/hdq_snap_readout.sv
rtl/hdq_snap.sv
rtl/hdq_feed.sv
rtl/hdq_top.sv
