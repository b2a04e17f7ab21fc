# Pairing stage with two pairs over four channels (0 and 3 on lane 0, 4 and 7 on lane 1),
# free pair settings changed in any cycle, PAIR_WINDOW 0 to 2, free opens, saturation,
# forced reports and CPD opens, unforced reports at least 3 samples after the open, a
# delay line of 1 cycle and VETO_WINDOW 0. The delay line only carries the reports, so
# its length does not change the properties, and the twin in simulation runs the real
# length with the full window and gap.
# prove: every property, bounded at depth 22 from reset, which takes a match from the
# opens to both reports leaving the stage.
# cover: a tie, a kept low gain, an absorbed first report and a vetoed kept report.
[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 22
cover: mode cover
cover: depth 22

[engines]
prove: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS -G REPORT_DELAY=1 -G VETO_WINDOW_MAX=0 hdq_pkg.sv hdq_pair.sv hdq_pairveto.sv hdq_pair_formal.sv --top hdq_pair_formal
prep -top hdq_pair_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_pair.sv
../rtl/hdq_pairveto.sv
hdq_pair_formal.sv
