# Equivalence of deliberate test bug m067 with the design. The fault changes the reset value of
# the armed prescale, and the proof shows on the mutated copy that no fill start or counting
# decision reads it before an arming loads it, so no reset value can be seen. make mutants runs
# it with @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_decide.sv hdq_snap_record.sv hdq_snap_record_formal.sv --top hdq_snap_record_formal
prep -top hdq_snap_record_formal

[files]
@MUTANT@/rtl/hdq_pkg.sv
@MUTANT@/rtl/hdq_snap_flag.sv
@MUTANT@/rtl/hdq_snap_window.sv
@MUTANT@/rtl/hdq_snap_decide.sv
@MUTANT@/rtl/hdq_snap_record.sv
@ROOT@/formal/hdq_snap_record_formal.sv
