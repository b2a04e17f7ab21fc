rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_secded_enc.sv
rtl/hdq_secded_dec.sv
rtl/hdq_evbuf.sv
dv/unit/evbuf/tb.sv
