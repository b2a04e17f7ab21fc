rtl/hdq_pkg.sv
rtl/hdq_ctrl_config.sv
rtl/hdq_ctrl_tmr.sv
rtl/hdq_ctrl.sv
dv/unit/ctrl/tb.sv
