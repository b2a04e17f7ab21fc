# Round-robin poll: a channel that keeps requesting is granted before CHANNELS grants go to
# others, and each pick is the first requesting channel after the last one served.
# Waveform credit counter: a packet of 6 to 517 words starts only with credits for all its
# words, the count never passes its cap, the cap never drops below 517, and the count moves by
# exactly the credit gained less the packet taken.
# prove4, prove8, prove16: every assertion of hdq_sched_poll and hdq_sched_credit by
# k-induction at depth 12, unbounded, at 4, 8 and the shipped 16 channels.
# cover4: every channel reaches the longest wait, CHANNELS - 1 other grants, then its own,
# and a waveform packet starts on the credit gained in the same cycle.
[tasks]
prove4
prove8
prove16
cover4

[options]
prove4: mode prove
prove8: mode prove
prove16: mode prove
cover4: mode cover
depth 12

[engines]
smtbmc yices

[script]
prove4: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=4 hdq_pkg.sv hdq_sched_poll.sv hdq_sched_credit.sv hdq_sched_formal.sv --top hdq_sched_formal
prove8: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=8 hdq_pkg.sv hdq_sched_poll.sv hdq_sched_credit.sv hdq_sched_formal.sv --top hdq_sched_formal
prove16: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=16 hdq_pkg.sv hdq_sched_poll.sv hdq_sched_credit.sv hdq_sched_formal.sv --top hdq_sched_formal
cover4: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=4 hdq_pkg.sv hdq_sched_poll.sv hdq_sched_credit.sv hdq_sched_formal.sv --top hdq_sched_formal
prep -top hdq_sched_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_sched_poll.sv
../rtl/hdq_sched_credit.sv
hdq_sched_formal.sv
