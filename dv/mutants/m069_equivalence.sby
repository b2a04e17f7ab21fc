# Equivalence of deliberate test bug m069 with the design. The fault changes the reset value of
# the count under a new prescale, and the proof shows on the mutated copy that nothing reads
# the count before a prescale start or a fill start loads it. The active prescale is assumed
# to keep its reset value up to the first prescale start, as control holds every COMMIT that
# changes it. make mutants runs it with @ROOT@ set to the repository and @MUTANT@ to the
# mutated copy.
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_snap_flag.sv hdq_snap_window.sv hdq_snap_decide.sv hdq_snap_record.sv hdq_snap_record_formal.sv m069_equivalence.sv --top hdq_snap_record_formal
prep -top hdq_snap_record_formal

[files]
@MUTANT@/rtl/hdq_pkg.sv
@MUTANT@/rtl/hdq_snap_flag.sv
@MUTANT@/rtl/hdq_snap_window.sv
@MUTANT@/rtl/hdq_snap_decide.sv
@MUTANT@/rtl/hdq_snap_record.sv
@ROOT@/formal/hdq_snap_record_formal.sv
@ROOT@/dv/mutants/m069_equivalence.sv
