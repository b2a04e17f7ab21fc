# Equivalence of deliberate test bug m029 with the design. Run from build/mutants after make mutants:
#   eqy -f ../../dv/mutants/m029_equivalence.eqy
# The delay-line RAM is a black box on both sides, since the fault is outside it.

[gold]
read_slang -D SYNTHESIS  ../../rtl/hdq_pkg.sv ../../rtl/hdq_ram_sp.sv ../../rtl/hdq_shaper_delay.sv ../../rtl/hdq_shaper_fast.sv ../../rtl/hdq_shaper.sv --top hdq_shaper
hierarchy -top hdq_shaper
blackbox hdq_ram_sp*
prep -top hdq_shaper
opt_clean

[gate]
read_slang -D SYNTHESIS  m029/rtl/hdq_pkg.sv m029/rtl/hdq_ram_sp.sv m029/rtl/hdq_shaper_delay.sv m029/rtl/hdq_shaper_fast.sv m029/rtl/hdq_shaper.sv --top hdq_shaper
hierarchy -top hdq_shaper
blackbox hdq_ram_sp*
prep -top hdq_shaper
opt_clean

[strategy sby]
use sby
depth 3
engine smtbmc yices
