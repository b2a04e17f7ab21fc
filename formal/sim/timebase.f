rtl/hdq_pkg.sv
rtl/hdq_sync.sv
rtl/hdq_delay.sv
rtl/hdq_timebase.sv
formal/hdq_timebase_formal.sv
formal/sim/hdq_timebase_formal_tb.sv
