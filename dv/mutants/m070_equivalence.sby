# Equivalence of deliberate test bug m070 with the design. The fault changes the reset value of
# the prescale that control sends to the snapshot unit, which the unit reads only with its
# start pulse (hdq_snap_decide loads it only under prescale_start). The proof shows on the
# mutated copy that every start pulse follows a load, so no reset value can be seen. make
# mutants runs it with @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
[tasks]
prove

[options]
prove: mode prove

[engines]
prove: abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS hdq_pkg.sv hdq_ctrl_tmr.sv hdq_ctrl_scrub.sv hdq_ctrl_irq.sv hdq_ctrl_apb.sv hdq_ctrl_config.sv hdq_ctrl.sv m070_equivalence.sv --top hdq_ctrl
prep -top hdq_ctrl

[files]
@MUTANT@/rtl/hdq_pkg.sv
@MUTANT@/rtl/hdq_ctrl_tmr.sv
@MUTANT@/rtl/hdq_ctrl_scrub.sv
@MUTANT@/rtl/hdq_ctrl_irq.sv
@MUTANT@/rtl/hdq_ctrl_apb.sv
@MUTANT@/rtl/hdq_ctrl_config.sv
@MUTANT@/rtl/hdq_ctrl.sv
@ROOT@/dv/mutants/m070_equivalence.sv
