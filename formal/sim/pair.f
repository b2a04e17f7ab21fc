rtl/hdq_pkg.sv
rtl/hdq_pair.sv
rtl/hdq_pairveto.sv
formal/hdq_pair_formal.sv
formal/sim/hdq_pair_formal_tb.sv
