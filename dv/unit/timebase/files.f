rtl/hdq_pkg.sv
rtl/hdq_sync.sv
rtl/hdq_delay.sv
rtl/hdq_timebase.sv
dv/unit/timebase/tb.sv
