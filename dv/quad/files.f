// Four instances and the burst trigger block with the testbench models
-f rtl/hdq.f
-f rtl/hdq_burst.f
+incdir+dv/quad
+incdir+dv/quad/tests
dv/tb/hdq_tb_apb_if.sv
dv/tb/hdq_tb_pkg.sv
dv/tb/hdq_regs_pkg.sv
dv/quad/hdq_quad_pkg.sv
dv/tb/hdq_tb_adc.sv
dv/tb/hdq_tb_time.sv
dv/tb/hdq_tb_sink.sv
dv/tb/hdq_tb_burst.sv
dv/quad/tb.sv
