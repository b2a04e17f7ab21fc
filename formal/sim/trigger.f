rtl/hdq_pkg.sv
rtl/hdq_trigger.sv
rtl/hdq_pulse.sv
formal/hdq_trigger_formal.sv
formal/sim/hdq_trigger_formal_tb.sv
