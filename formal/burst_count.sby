# Burst count unit: every feed report counted exactly once, in the bin of its port cycle,
# against a shadow count per instance and band. Feeds, live bits, settings, ENABLE and the
# restart pulse are free. Settings change only at a boundary or while disabled, ENABLE at
# most once in three cycles, and BIN_CYCLES is any value of its register range.
# prove: every property at full size (16 counters of 16 bits, 24-bit bin timer, saturation
# included) by k-induction at depth 4 (unbounded).
# cover: a report in a boundary cycle, the record of a second bin, a history restart with a
# live gap, with BIN_CYCLES from 3, to depth 16.
[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_burst_pkg.sv hdq_burst_count.sv hdq_burst_count_formal.sv --top hdq_burst_count_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G BIN_CYCLES_LEAST=3 hdq_pkg.sv hdq_burst_pkg.sv hdq_burst_count.sv hdq_burst_count_formal.sv --top hdq_burst_count_formal
prep -top hdq_burst_count_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_burst_pkg.sv
../rtl/hdq_burst_count.sv
hdq_burst_count_formal.sv
