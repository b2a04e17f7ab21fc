# Event buffer: nothing lost or duplicated, list integrity, 4 channels. Bounded proofs:
# 4 entries to depth 20 and 8 entries to depth 24, from reset through the free-list rebuild.
[tasks]
bmc4
bmc8
cover

[options]
bmc4: mode bmc
bmc4: depth 20
bmc8: mode bmc
bmc8: depth 24
cover: mode cover
cover: depth 24

[engines]
bmc4: abc bmc3
bmc8: abc bmc3
cover: smtbmc yices

[script]
bmc4: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
bmc8: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=8 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
prep -top hdq_evbuf_formal

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_ram_sp.sv
../rtl/hdq_secded_enc.sv
../rtl/hdq_secded_dec.sv
../rtl/hdq_evbuf.sv
hdq_evbuf_formal.sv
