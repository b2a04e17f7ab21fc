# Burst engine: the background unit with its pass sequencer, the windows and the tests, wired
# as in the block, at full size. The counts of each bin, its live and restart flags, the
# settings and ENABLE are free. Bins last at least BIN_CYCLES_MIN cycles, settings change only
# at a boundary or while disabled, and ENABLE at most once in three cycles. The verdict of
# every test is free (a cut point), so the hold-off holds whatever the tests find, and so are
# the averages, the latches and the record of S and B, which no property reads.
# pass: every pass has ended (no average, window step or test slot issued or in flight)
# within PASS_BOUND cycles of its boundary, the next counts find the sequencer idle, and the
# result comes RESULT_LATENCY - 1 cycles after the boundary, by k-induction at depth 2
# (unbounded).
# windows: in each test slot of a level t = 0 to 3 that steps, the window of a watched
# instance and band of free choice is the sum of its last 2^t bins, bins before the enable
# counting 0, by k-induction at depth 2 (unbounded).
# holdoff: no trigger in the HOLDOFF bins after the last one, with the HOLDOFF in force at
# that trigger, by k-induction at depth 2 (unbounded).
[tasks]
pass
windows
holdoff

[options]
pass: mode prove
pass: depth 2
windows: mode prove
windows: depth 2
holdoff: mode prove
holdoff: depth 2

[engines]
smtbmc bitwuzla

[script]
pass: read_slang -D FORMAL -D SYNTHESIS -G CHECK_WINDOWS=0 -G CHECK_HOLDOFF=0 hdq_pkg.sv hdq_burst_pkg.sv hdq_burst_background.sv hdq_burst_windows.sv hdq_burst_test.sv hdq_burst_engine_formal.sv --top hdq_burst_engine_formal
windows: read_slang -D FORMAL -D SYNTHESIS -G CHECK_HOLDOFF=0 hdq_pkg.sv hdq_burst_pkg.sv hdq_burst_background.sv hdq_burst_windows.sv hdq_burst_test.sv hdq_burst_engine_formal.sv --top hdq_burst_engine_formal
holdoff: read_slang -D FORMAL -D SYNTHESIS -G CHECK_WINDOWS=0 hdq_pkg.sv hdq_burst_pkg.sv hdq_burst_background.sv hdq_burst_windows.sv hdq_burst_test.sv hdq_burst_engine_formal.sv --top hdq_burst_engine_formal
prep -top hdq_burst_engine_formal
cutpoint w:u_test.verdict_pass w:u_test.record_signal w:u_test.record_background w:u_background.average w:u_background.latch_current
opt_clean

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_burst_pkg.sv
../rtl/hdq_burst_background.sv
../rtl/hdq_burst_windows.sv
../rtl/hdq_burst_test.sv
hdq_burst_engine_formal.sv
