[tasks]
queue        prove
cover        cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_sorter_delayed_formal ao_ram_1r1w.v ao_sorter_queue.v ao_sorter_delayed.v ao_sorter_delayed_formal.sv
prep -top ao_sorter_delayed_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_ram_1r1w.v
rtl/ao_sorter_queue.v
rtl/ao_sorter_delayed.v
rtl/include/ao_sorter_defs.vh rtl/include/ao_sorter_defs.vh
dv/formal/sorter_delayed/ao_sorter_delayed_formal.sv
