# Snapshot unit on a small ring of 32 samples a capture channel (16 words), with free settings
# within the COMMIT rules, free commands, opens, taps, burst pulses and backpressure: from the
# start of a record's readout until its last packet has ended (or the packet on the stream,
# after an ARM or ABORT), no word of the record is written and the ring is read only then.
# bmc: every property from reset, bounded at depth 60 cycles, which reaches a record's
# readout, its packets and an ARM during them (see cover).
# cover: a record of two packets under protection, from reset within 60 cycles.
# cover_cut: an ARM or ABORT that waits for the packet on the stream, from reset within 60 cycles.
[tasks]
bmc
cover
cover_cut

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60
cover_cut: mode cover
cover_cut: depth 60

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla
cover_cut: smtbmc bitwuzla

[script]
cover_cut: read_slang -D FORMAL -D SYNTHESIS -D SNAP_COVER_CUT hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_decode.sv hdq_snap_capture.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_record.sv hdq_snap_readout.sv hdq_snap.sv hdq_snap_formal.sv --top hdq_snap_formal
~cover_cut: read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_decode.sv hdq_snap_capture.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_record.sv hdq_snap_readout.sv hdq_snap.sv hdq_snap_formal.sv --top hdq_snap_formal
prep -top hdq_snap_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_ram_sp.sv
../rtl/hdq_secded_enc.sv
../rtl/hdq_secded_dec.sv
../rtl/hdq_spectra_decode.sv
../rtl/hdq_snap_capture.sv
../rtl/hdq_snap_flag.sv
../rtl/hdq_snap_window.sv
../rtl/hdq_snap_record.sv
../rtl/hdq_snap_readout.sv
../rtl/hdq_snap.sv
hdq_snap_formal.sv
