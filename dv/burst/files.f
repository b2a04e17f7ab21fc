-f rtl/hdq_burst.f
+incdir+dv/burst
+incdir+dv/burst/tests
dv/tb/hdq_tb_apb_if.sv
dv/tb/hdq_tb_pkg.sv
dv/burst/burst_tb_pkg.sv
dv/burst/tb.sv
