# Pairing stage with two pairs over four channels (0 and 3 on lane 0, 4 and 7 on lane 1),
# free pair settings changed in any cycle, PAIR_WINDOW 0 to 15, VETO_WINDOW 0 to 3, the
# stage's own report delay, free opens, saturation, forced reports and CPD opens, and
# unforced reports at least 16 samples after the open, as the report point keeps them.
# prove: every property, unbounded, by property directed reachability.
# cover: a tie, a kept low gain, an absorbed first report and a vetoed kept report.
[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_pair.sv hdq_pairveto.sv hdq_pair_formal.sv --top hdq_pair_formal
prep -top hdq_pair_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_pair.sv
../rtl/hdq_pairveto.sv
hdq_pair_formal.sv
