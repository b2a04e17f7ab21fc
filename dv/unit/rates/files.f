rtl/hdq_pkg.sv
rtl/hdq_rates.sv
dv/unit/rates/tb.sv
