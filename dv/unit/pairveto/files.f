rtl/hdq_pkg.sv
rtl/hdq_pair.sv
rtl/hdq_pairveto.sv
dv/tb/hdq_tb_cover_pair.sv
dv/tb/hdq_tb_cover_veto.sv
dv/unit/pairveto/tb.sv
