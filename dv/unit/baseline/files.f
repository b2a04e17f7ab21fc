rtl/hdq_pkg.sv
rtl/hdq_baseline.sv
dv/unit/baseline/cover.sv
dv/unit/baseline/tb.sv
