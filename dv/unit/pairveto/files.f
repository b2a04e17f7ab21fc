rtl/hdq_pkg.sv
rtl/hdq_pair.sv
rtl/hdq_pairveto.sv
dv/unit/pairveto/tb.sv
