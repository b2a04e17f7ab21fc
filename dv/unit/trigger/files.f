rtl/hdq_pkg.sv
rtl/hdq_trigger.sv
rtl/hdq_cfd_divide.sv
rtl/hdq_cfd.sv
rtl/hdq_pulse.sv
dv/tb/hdq_tb_cover_cfd.sv
dv/tb/hdq_tb_cover_pulse.sv
dv/tb/hdq_tb_cover_trigger.sv
dv/unit/trigger/tb.sv
