rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_secded_enc.sv
rtl/hdq_secded_dec.sv
rtl/hdq_evbuf.sv
formal/hdq_evbuf_formal.sv
formal/sim/hdq_evbuf_formal_tb.sv
