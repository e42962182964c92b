[tasks]
group        prove
cover        cover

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
read_slang -I rtl/include --top ao_sorter_window_formal ao_sorter_window.v ao_sorter_window_formal.sv
prep -top ao_sorter_window_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_sorter_window.v
rtl/include/ao_sorter_defs.vh rtl/include/ao_sorter_defs.vh
dv/formal/sorter_window/ao_sorter_window_formal.sv
