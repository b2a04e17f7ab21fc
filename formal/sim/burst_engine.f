rtl/hdq_pkg.sv
rtl/hdq_burst_pkg.sv
rtl/hdq_burst_background.sv
rtl/hdq_burst_windows.sv
rtl/hdq_burst_test.sv
formal/hdq_burst_engine_formal.sv
formal/sim/hdq_burst_engine_formal_tb.sv
