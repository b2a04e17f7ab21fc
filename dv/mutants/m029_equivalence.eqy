# Equivalence of deliberate test bug m029 with the design. make mutants runs it with
# @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
# The delay-line RAM is a black box on both sides, since the fault is outside it.

[gold]
read_slang -D SYNTHESIS  @ROOT@/rtl/hdq_pkg.sv @ROOT@/rtl/hdq_ram_sp.sv @ROOT@/rtl/hdq_shaper_delay.sv @ROOT@/rtl/hdq_shaper_fast.sv @ROOT@/rtl/hdq_shaper.sv --top hdq_shaper
hierarchy -top hdq_shaper
blackbox hdq_ram_sp*
prep -top hdq_shaper
opt_clean

[gate]
read_slang -D SYNTHESIS  @MUTANT@/rtl/hdq_pkg.sv @MUTANT@/rtl/hdq_ram_sp.sv @MUTANT@/rtl/hdq_shaper_delay.sv @MUTANT@/rtl/hdq_shaper_fast.sv @MUTANT@/rtl/hdq_shaper.sv --top hdq_shaper
hierarchy -top hdq_shaper
blackbox hdq_ram_sp*
prep -top hdq_shaper
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc yices
