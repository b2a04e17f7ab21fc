rtl/hdq_pkg.sv
rtl/hdq_cfd_divide.sv
rtl/hdq_cfd.sv
rtl/hdq_pulse.sv
dv/unit/cfd/tb.sv
