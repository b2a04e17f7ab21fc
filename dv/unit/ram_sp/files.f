rtl/hdq_ram_sp.sv
dv/unit/ram_sp/ram_check.sv
dv/unit/ram_sp/tb.sv
