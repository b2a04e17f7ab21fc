rtl/hdq_pkg.sv
rtl/hdq_ctrl_config.sv
rtl/hdq_ctrl_tmr.sv
rtl/hdq_ctrl_irq.sv
rtl/hdq_ctrl_scrub.sv
rtl/hdq_ctrl_apb.sv
rtl/hdq_ctrl.sv
dv/unit/ctrl/tb.sv
