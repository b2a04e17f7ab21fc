dv/gate/hdq_fakeram_model.sv
dv/gate/fakeram_256x128.sv
dv/gate/fakeram7_2048x39.sv
rtl/asap7/hdq_ram_sp.sv
dv/unit/ram_sp/ram_check.sv
dv/unit/ram_sp/tb.sv
