# Time base: exact carry, one counter step a period, carry order and time packet loss.
# prove: every property by k-induction at depth 10, with sample periods of one to four cycles,
# UTC strobes and burst triggers in any cycle (consecutive ones included) and any TIME_SET
# value.
# utc_any: UTC strobes in any cycle and no reads, bounded to depth 44 from reset, which
# fills the 32-packet FIFO. Only the packets beyond the free places are dropped, and the
# loss count holds with them.
# cover: a watched carry leaves behind older packets, and a wrap meets a PPS edge.
# cover_drops: two, three and four packets dropped in one cycle, reached from reset.
[tasks]
prove
utc_any
cover
cover_drops

[options]
prove: mode prove
prove: depth 10
utc_any: mode bmc
utc_any: depth 44
cover: mode cover
cover: depth 16
cover_drops: mode cover
cover_drops: depth 44

[engines]
prove: smtbmc yices
utc_any: abc bmc3
cover: smtbmc yices
cover_drops: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -G UTC_SPACING=1 hdq_pkg.sv hdq_sync.sv hdq_delay.sv hdq_timebase.sv hdq_timebase_formal.sv --top hdq_timebase_formal
utc_any: read_slang -D FORMAL -D SYNTHESIS -G UTC_SPACING=1 -G CHECK_ORDER=0 -G FILL_ONLY=1 hdq_pkg.sv hdq_sync.sv hdq_delay.sv hdq_timebase.sv hdq_timebase_formal.sv --top hdq_timebase_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G UTC_SPACING=1 hdq_pkg.sv hdq_sync.sv hdq_delay.sv hdq_timebase.sv hdq_timebase_formal.sv --top hdq_timebase_formal
cover_drops: read_slang -D FORMAL -D SYNTHESIS -G UTC_SPACING=1 -G CHECK_ORDER=0 -G FILL_ONLY=1 hdq_pkg.sv hdq_sync.sv hdq_delay.sv hdq_timebase.sv hdq_timebase_formal.sv --top hdq_timebase_formal
prep -top hdq_timebase_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_sync.sv
../rtl/hdq_delay.sv
../rtl/hdq_timebase.sv
hdq_timebase_formal.sv
