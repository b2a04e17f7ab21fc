rtl/hdq_pkg.sv
rtl/hdq_ram_sp.sv
rtl/hdq_secded_enc.sv
rtl/hdq_secded_dec.sv
rtl/hdq_evbuf.sv
rtl/hdq_sched_fifo.sv
rtl/hdq_sched_poll.sv
rtl/hdq_sched_credit.sv
rtl/hdq_sched_admit.sv
rtl/hdq_sched.sv
dv/tb/hdq_tb_cover_admit.sv
dv/unit/sched/tb.sv
