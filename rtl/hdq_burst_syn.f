// Synthesis sources of hdq_burst: the simulation list, which holds no RAM wrapper
rtl/hdq_pkg.sv
rtl/hdq_burst_pkg.sv
rtl/hdq_rst_sync.sv
rtl/hdq_ctrl_tmr.sv
rtl/hdq_ctrl_irq.sv
rtl/hdq_ctrl_scrub.sv
rtl/hdq_ctrl_apb.sv
rtl/hdq_burst_count.sv
rtl/hdq_burst_ctrl_config.sv
rtl/hdq_burst_ctrl.sv
rtl/hdq_burst_background.sv
rtl/hdq_burst_windows.sv
rtl/hdq_burst_test.sv
rtl/hdq_burst.sv
