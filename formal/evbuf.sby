# Event buffer: nothing lost or duplicated, list integrity, in-order delivery, 4 channels.
# prove4, prove8: every invariant by k-induction at depth 1, at 4 and 8 entries, unbounded.
# cover: a third event of one channel, a full buffer and a response after a flush, at 4
# entries, to depth 24.
[tasks]
prove4
prove8
cover

[options]
prove4: mode prove
prove4: depth 1
prove8: mode prove
prove8: depth 1
cover: mode cover
cover: depth 24

[engines]
prove4: smtbmc bitwuzla
prove8: smtbmc bitwuzla
cover: smtbmc yices

[script]
prove4: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
prove8: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=8 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
cover: read_slang -D FORMAL -D SYNTHESIS -G ENTRIES=4 hdq_pkg.sv hdq_ram_sp.sv hdq_secded_enc.sv hdq_secded_dec.sv hdq_evbuf.sv hdq_evbuf_formal.sv --top hdq_evbuf_formal
prep -top hdq_evbuf_formal
prove4: memory_map
prove4: opt -fast
prove8: memory_map
prove8: opt -fast

[files]
../rtl/hdq_pkg.sv
../rtl/hdq_ram_sp.sv
../rtl/hdq_secded_enc.sv
../rtl/hdq_secded_dec.sv
../rtl/hdq_evbuf.sv
hdq_evbuf_formal.sv
