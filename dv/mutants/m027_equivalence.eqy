# Equivalence of deliberate test bug m027 with the design. make mutants runs it with
# @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
# SAT proves the partitions, and the model checker takes any that it leaves open.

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

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
