# Equivalence of deliberate test bug m027 with the design. make mutants runs it with
# @ROOT@ set to the repository and @MUTANT@ to the mutated copy.

[gold]
read_slang -D SYNTHESIS  @ROOT@/rtl/hdq_pkg.sv @ROOT@/rtl/hdq_shaper_fast.sv --top hdq_shaper_fast
prep -top hdq_shaper_fast
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS  @MUTANT@/rtl/hdq_pkg.sv @MUTANT@/rtl/hdq_shaper_fast.sv --top hdq_shaper_fast
prep -top hdq_shaper_fast
memory_map
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc yices
