# Equivalence of deliberate test bug m029 with the design. make mutants runs it with
# @ROOT@ set to the repository and @MUTANT@ to the mutated copy.
# The delay line and the fast filter are black boxes on both sides, since the fault
# is outside them and their sources are the same. Their inputs are still compared.
# SAT proves the partitions, and the model checker takes any that it leaves open.

[gold]
read_slang -D SYNTHESIS  @ROOT@/rtl/hdq_pkg.sv @ROOT@/rtl/hdq_ram_sp.sv @ROOT@/rtl/hdq_shaper_delay.sv @ROOT@/rtl/hdq_shaper_fast.sv @ROOT@/rtl/hdq_shaper.sv --top hdq_shaper --blackboxed-module hdq_shaper_delay --blackboxed-module hdq_shaper_fast
prep -top hdq_shaper
opt_clean

[gate]
read_slang -D SYNTHESIS  @MUTANT@/rtl/hdq_pkg.sv @MUTANT@/rtl/hdq_ram_sp.sv @MUTANT@/rtl/hdq_shaper_delay.sv @MUTANT@/rtl/hdq_shaper_fast.sv @MUTANT@/rtl/hdq_shaper.sv --top hdq_shaper --blackboxed-module hdq_shaper_delay --blackboxed-module hdq_shaper_fast
prep -top hdq_shaper
opt_clean

[strategy sat]
use sat
depth 3

[strategy sby]
use sby
depth 3
engine smtbmc yices
