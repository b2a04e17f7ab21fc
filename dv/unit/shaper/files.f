rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_shaper_fast.sv
rtl/hdq_shaper_delay.sv
rtl/hdq_shaper.sv
dv/unit/shaper/tb.sv
