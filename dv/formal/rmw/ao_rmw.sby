[tasks]
lat1        prove l1
lat2        prove l2
cover_lat1  cover l1
cover_lat2  cover l2

[options]
prove: mode prove
prove: depth 8
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc yices
cover: smtbmc yices

[script]
l1: read_slang -G RAM_LATENCY=1 --top ao_rmw_formal ao_ram_1r1w.v ao_rmw.v ao_rmw_formal.sv
l2: read_slang -G RAM_LATENCY=2 --top ao_rmw_formal ao_ram_1r1w.v ao_rmw.v ao_rmw_formal.sv
prep -top ao_rmw_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_ram_1r1w.v
rtl/ao_rmw.v
dv/formal/rmw/ao_rmw_formal.sv
dv/formal/ao_formal_start.svh
