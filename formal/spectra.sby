# Spectra unit on one lane of two channels (four in slots4), every report counted once in the
# bank of its admission cycle and read out as such, against a model of the integrations. One
# bin of free choice is watched, reports come 16 sample periods apart on a channel, ticks 9
# apart, and SPEC_PERIOD is 1 or 2. The settings, ticks, takes, backpressure and port
# acceptance are free, and the banks start with any contents. With one bin watched the others
# are free in the induction, so the UNCORRECTABLE status bit is checked only by the
# simulation run.
# prove4: every property, the packet words included, with the invariants that tie the unit to
# the model, at 4 bins by k-induction at depth 4 (unbounded).
# prove8: the same at 8 bins.
# slots4: the same with the lane's four slots at 4 bins.
# cover4: a report admitted in a swap cycle, an increment on the watched word and one that
# lands after its integration closed, from reset within 75 cycles.
[tasks]
prove4
prove8
slots4
cover4

[options]
prove8: mode prove
prove8: depth 4
prove4: mode prove
prove4: depth 4
slots4: mode prove
slots4: depth 4
cover4: mode cover
cover4: depth 75

[engines]
prove8: smtbmc bitwuzla
prove4: smtbmc bitwuzla
slots4: smtbmc bitwuzla
cover4: smtbmc yices

[script]
prove8: read_slang -D FORMAL -D SYNTHESIS -G BINS=8 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_bin.sv hdq_spectra_decode.sv hdq_spectra_lane.sv hdq_spectra_readout.sv hdq_spectra.sv hdq_spectra_formal.sv --top hdq_spectra_formal
prove4: read_slang -D FORMAL -D SYNTHESIS -G BINS=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_bin.sv hdq_spectra_decode.sv hdq_spectra_lane.sv hdq_spectra_readout.sv hdq_spectra.sv hdq_spectra_formal.sv --top hdq_spectra_formal
slots4: read_slang -D FORMAL -D SYNTHESIS -G BINS=4 -G SLOTS=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_bin.sv hdq_spectra_decode.sv hdq_spectra_lane.sv hdq_spectra_readout.sv hdq_spectra.sv hdq_spectra_formal.sv --top hdq_spectra_formal
cover4: read_slang -D FORMAL -D SYNTHESIS -G BINS=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_spectra_bin.sv hdq_spectra_decode.sv hdq_spectra_lane.sv hdq_spectra_readout.sv hdq_spectra.sv hdq_spectra_formal.sv --top hdq_spectra_formal
prep -top hdq_spectra_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_ram_sp.sv
../rtl/hdq_secded_enc.sv
../rtl/hdq_secded_dec.sv
../rtl/hdq_spectra_bin.sv
../rtl/hdq_spectra_decode.sv
../rtl/hdq_spectra_lane.sv
../rtl/hdq_spectra_readout.sv
../rtl/hdq_spectra.sv
hdq_spectra_formal.sv
