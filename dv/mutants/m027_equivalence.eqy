# Equivalence of deliberate test bug m027 with the design. Run from build/mutants after make mutants:
#   eqy -f ../../dv/mutants/m027_equivalence.eqy

[gold]
read_slang -D SYNTHESIS  ../../rtl/hdq_pkg.sv ../../rtl/hdq_shaper_fast.sv --top hdq_shaper_fast
prep -top hdq_shaper_fast
memory_map
opt_clean

[gate]
read_slang -D SYNTHESIS  m027/rtl/hdq_pkg.sv m027/rtl/hdq_shaper_fast.sv --top hdq_shaper_fast
prep -top hdq_shaper_fast
memory_map
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc yices
