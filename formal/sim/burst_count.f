rtl/hdq_pkg.sv
rtl/hdq_burst_pkg.sv
rtl/hdq_burst_count.sv
formal/hdq_burst_count_formal.sv
formal/sim/hdq_burst_count_formal_tb.sv
