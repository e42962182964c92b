[tasks]
iter1       prove n1
iter2       prove n2
wide_iter1  prove w1
wide_iter2  prove w2
cover_iter1 cover n1
cover_iter2 cover n2
cover_wide  cover w2

[options]
prove: mode prove
cover: mode cover
cover: depth 12
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
n1: read_slang -I rtl/include -G BANKS=4 -G MATCH_ITER=1 --top ao_arbiter_formal ao_arbiter.v ao_arbiter_formal.sv
n2: read_slang -I rtl/include -G BANKS=4 -G MATCH_ITER=2 --top ao_arbiter_formal ao_arbiter.v ao_arbiter_formal.sv
w1: read_slang -I rtl/include -G BANKS=8 -G QUEUE_DEPTH=2 -G PAYLOAD_W=1 -G MATCH_ITER=1 --top ao_arbiter_formal ao_arbiter.v ao_arbiter_formal.sv
w2: read_slang -I rtl/include -G BANKS=8 -G QUEUE_DEPTH=2 -G PAYLOAD_W=1 -G MATCH_ITER=2 --top ao_arbiter_formal ao_arbiter.v ao_arbiter_formal.sv
prep -top ao_arbiter_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_arbiter.v
rtl/include/ao_size_formal.vh rtl/include/ao_size_formal.vh
dv/formal/arbiter/ao_arbiter_formal.sv
