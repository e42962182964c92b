[tasks]
order    prove free
nolate   prove monotone
cover    cover free

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
free: read_slang -I rtl/include -G MONOTONE=0 --top ao_sorter_merge_formal ao_sorter_merge_node.v ao_sorter_merge.v ao_sorter_merge_formal.sv
monotone: read_slang -I rtl/include -G MONOTONE=1 --top ao_sorter_merge_formal ao_sorter_merge_node.v ao_sorter_merge.v ao_sorter_merge_formal.sv
prep -top ao_sorter_merge_formal
memory_map
opt -fast

[files]
rtl/ao_sorter_merge_node.v
rtl/ao_sorter_merge.v
rtl/include/ao_sorter_defs.vh rtl/include/ao_sorter_defs.vh
dv/formal/sorter_merge/ao_sorter_merge_formal.sv
