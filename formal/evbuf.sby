# Event buffer: nothing lost or duplicated, list integrity, in-order delivery, 4 channels.
# prove4: k-induction (mode prove, depth 2) at 4 entries, unbounded.
# bmc8: bounded (mode bmc, depth 24) at 8 entries, from reset through the free-list rebuild.
# cover: mode cover, depth 24, at 4 entries.
[tasks]
prove4
bmc8
cover

[options]
prove4: mode prove
prove4: depth 2
bmc8: mode bmc
bmc8: depth 24
cover: mode cover
cover: depth 24

[engines]
prove4: smtbmc bitwuzla
bmc8: abc bmc3
cover: smtbmc yices

[script]
prove4: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
bmc8: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=8 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
prep -top hdq_evbuf_formal
prove4: memory_map
prove4: opt -fast

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_ram_sp.sv
../rtl/hdq_secded_enc.sv
../rtl/hdq_secded_dec.sv
../rtl/hdq_evbuf.sv
hdq_evbuf_formal.sv
