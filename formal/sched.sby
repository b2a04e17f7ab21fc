# Scheduler poll: a channel that keeps a resident event is granted within CHANNELS grants.
# Unbounded proofs by induction at 4 and 8 channels, and a cover of the longest wait.
[tasks]
prove4
prove8
cover4

[options]
prove4: mode prove
prove8: mode prove
cover4: mode cover
depth 12

[engines]
smtbmc yices

[script]
prove4: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=4 hdq_sched_poll.sv --top hdq_sched_poll
prove8: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=8 hdq_sched_poll.sv --top hdq_sched_poll
cover4: read_slang -D FORMAL -D SYNTHESIS -G CHANNELS=4 hdq_sched_poll.sv --top hdq_sched_poll
prep -top hdq_sched_poll

[files]
../rtl/hdq_sched_poll.sv
