# Snapshot unit on a small ring of 32 samples a capture channel (16 words), with free settings
# within the COMMIT rules, free commands, opens, taps, burst pulses and backpressure: from the
# start of a record's readout until its last packet has ended (or the packet on the stream,
# after an ARM or ABORT), no word of the record is written and the ring is read only then.
# bmc: every property from reset, bounded at depth 60 cycles, which reaches a record's
# readout, its packets and an ARM or ABORT during them (see cover). Property directed
# reachability (abc pdr) ran 20 minutes on this harness without an answer, so the check is
# bounded.
# cover: a record of two packets under protection (reached at step 40), and an ARM or ABORT
# that waits for the packet on the stream (step 46), from reset within 60 cycles.
[tasks]
bmc
cover

[options]
bmc: mode bmc
bmc: depth 60
cover: mode cover
cover: depth 60
# A trace of this design takes the solver minutes to write, so the covers report their step only
cover: vcd off

[engines]
bmc: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_decode.sv hdq_snap_capture.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_decide.sv hdq_snap_record.sv hdq_snap_readout.sv hdq_snap.sv hdq_snap_formal.sv --top hdq_snap_formal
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
../rtl/hdq_snap_decide.sv
../rtl/hdq_snap_record.sv
../rtl/hdq_snap_readout.sv
../rtl/hdq_snap.sv
hdq_snap_formal.sv
