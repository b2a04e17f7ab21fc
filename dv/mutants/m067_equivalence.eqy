# Equivalence of deliberate test bug m067 with the design, from reset. make mutants runs it with
# @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
# The reset value of prescale is loaded again at every arming, and before the first one no
# decision counts. The registers that carry this stay unmatched so that PDR sees them.

[gold]
read_slang -D SYNTHESIS @ROOT@/rtl/hdq_pkg.sv @ROOT@/rtl/hdq_snap_decide.sv @ROOT@/rtl/hdq_snap_flag.sv @ROOT@/rtl/hdq_snap_window.sv @ROOT@/rtl/hdq_snap_record.sv @ROOT@/dv/mutants/hdq_snap_record_from_reset.sv --top hdq_snap_record_from_reset
prep -top hdq_snap_record_from_reset
flatten
opt_clean
rename -hide w:* i:* o:* %u t:$*ff* %co:+[Q] w:* %i %u %d

[gate]
read_slang -D SYNTHESIS @MUTANT@/rtl/hdq_pkg.sv @MUTANT@/rtl/hdq_snap_decide.sv @MUTANT@/rtl/hdq_snap_flag.sv @MUTANT@/rtl/hdq_snap_window.sv @MUTANT@/rtl/hdq_snap_record.sv @ROOT@/dv/mutants/hdq_snap_record_from_reset.sv --top hdq_snap_record_from_reset
prep -top hdq_snap_record_from_reset
flatten
opt_clean
rename -hide w:* i:* o:* %u t:$*ff* %co:+[Q] w:* %i %u %d

[match *]
gold-nomatch started
gold-nomatch u_record.state
gold-nomatch u_record.arm_wait
gold-nomatch u_record.u_decide.decide_counting
gold-nomatch u_record.u_decide.left
gold-nomatch u_record.prescale
gold-nomatch u_record.u_decide.decide_prescale

[collect *]
join *

[strategy pdr]
use sby
engine abc pdr
xprop off
