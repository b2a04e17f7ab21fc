rtl/hdq_pkg.sv
rtl/hdq_sched_poll.sv
rtl/hdq_sched_credit.sv
formal/hdq_sched_formal.sv
formal/sim/hdq_sched_formal_tb.sv
