# Classifier hold-off on one lane of four channels, trigger and pulse stage, with free
# settings held for the trace: RISE_QUAL and FALL_QUAL 1 to 3, SAT_HOLDOFF 1 to 7,
# NORMAL_DEADTIME 1 to 31, MAX_DURATION 1 to 63, PEAK_DELAY and VETO_WINDOW 0 to 3.
# prove: every property, without forced apply, by k-induction at depth 8 (unbounded).
# forced: the close and class properties with forced apply, by k-induction at depth 8.
# Bitwuzla takes about 23 s of processor time on each of the two, yices 52 to 62 s.
# cover: a saturated report, a late saturation and a live sample after a hold-off,
# to depth 40, with the earliest report 2 samples after the qualification instead
# of 16 so that a report fits in the trace.
[tasks]
prove
forced
cover

[options]
prove: mode prove
prove: depth 8
forced: mode prove
forced: depth 8
cover: mode cover
cover: depth 40

[engines]
prove: smtbmc bitwuzla
forced: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS -G ALLOW_FORCE=0 hdq_pkg.sv hdq_trigger.sv hdq_pulse.sv hdq_trigger_formal.sv --top hdq_trigger_formal
forced: read_slang -D FORMAL -D SYNTHESIS -G ALLOW_FORCE=1 hdq_pkg.sv hdq_trigger.sv hdq_pulse.sv hdq_trigger_formal.sv --top hdq_trigger_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G ALLOW_FORCE=0 -G PARTNER_REACH=2 hdq_pkg.sv hdq_trigger.sv hdq_pulse.sv hdq_trigger_formal.sv --top hdq_trigger_formal
prep -top hdq_trigger_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_trigger.sv
../rtl/hdq_pulse.sv
hdq_trigger_formal.sv
