-f rtl/hdq.f
+incdir+dv/tb
+incdir+dv/tests
dv/tb/hdq_tb_apb_if.sv
dv/tb/hdq_tb_pkg.sv
dv/tb/hdq_regs_pkg.sv
dv/tb/hdq_tb_adc.sv
dv/tb/hdq_tb_time.sv
dv/tb/hdq_tb_sink.sv
dv/tb/hdq_tb_burst.sv
dv/tb/hdq_tb_cover.sv
dv/tb/hdq_tb_cover_cfd.sv
dv/tb/hdq_tb_cover_pulse.sv
dv/tb/hdq_tb_cover_pair.sv
dv/tb/hdq_tb_cover_veto.sv
dv/tb/hdq_tb_cover_admit.sv
dv/tb/hdq_tb_cover_trigger.sv
dv/tb/hdq_tb_cover_spectra.sv
dv/tb/hdq_tb_cover_snap.sv
dv/tb/tb.sv
