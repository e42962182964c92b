[tasks]
drain prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 20
timeout 900

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_control_formal ao_control.v ao_control_formal.sv
prep -top ao_control_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_control.v
rtl/include/ao_defs.vh rtl/include/ao_defs.vh
rtl/include/ao_size_formal.vh rtl/include/ao_size_formal.vh
dv/formal/control/ao_control_formal.sv
dv/formal/ao_formal_start.svh
