rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_secded_enc.sv
rtl/hdq_secded_dec.sv
rtl/hdq_spectra_bin.sv
rtl/hdq_spectra_decode.sv
rtl/hdq_spectra_lane.sv
rtl/hdq_spectra_readout.sv
rtl/hdq_spectra.sv
dv/tb/hdq_tb_cover_spectra.sv
dv/unit/spectra/tb.sv
