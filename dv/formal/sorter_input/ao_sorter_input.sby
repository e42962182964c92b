[tasks]
screen prove
cover  cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_sorter_input_formal ao_crc8.v ao_sorter_input.v ao_sorter_input_formal.sv
prep -top ao_sorter_input_formal
memory_map
opt -fast

[files]
rtl/ao_crc8.v
rtl/ao_sorter_input.v
rtl/include/ao_sorter_defs.vh rtl/include/ao_sorter_defs.vh
dv/formal/sorter_input/ao_sorter_input_formal.sv
dv/formal/ao_formal_start.svh
