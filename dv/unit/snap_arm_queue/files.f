+define+SNAP_CASE_ARM_QUEUE
rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_secded_enc.sv
rtl/hdq_secded_dec.sv
rtl/hdq_spectra_decode.sv
rtl/hdq_snap_capture.sv
rtl/hdq_snap_flag.sv
rtl/hdq_snap_window.sv
rtl/hdq_snap_decide.sv
rtl/hdq_snap_record.sv
rtl/hdq_snap_readout.sv
rtl/hdq_snap.sv
dv/tb/hdq_tb_cover_snap.sv
dv/unit/snap/tb.sv
