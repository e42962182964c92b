[tasks]
order    prove free
nolate   prove monotone
cover    cover free
tree       bmc tree
cover_tree cover tree depth9

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 24
depth9: depth 9
bmc: mode bmc
bmc: depth 9
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices
bmc: smtbmc bitwuzla

[script]
free: read_slang -I rtl/include -G MONOTONE=0 --top ao_sorter_merge_formal ao_sorter_merge_node.v ao_sorter_merge.v ao_sorter_merge_formal.sv
monotone: read_slang -I rtl/include -G MONOTONE=1 --top ao_sorter_merge_formal ao_sorter_merge_node.v ao_sorter_merge.v ao_sorter_merge_formal.sv
tree: read_slang -I rtl/include --top ao_sorter_merge_tree_formal ao_sorter_merge_node.v ao_sorter_merge.v ao_sorter_merge_tree_formal.sv
free: prep -top ao_sorter_merge_formal
monotone: prep -top ao_sorter_merge_formal
tree: prep -top ao_sorter_merge_tree_formal
memory_map
opt -fast

[files]
rtl/ao_sorter_merge_node.v
rtl/ao_sorter_merge.v
rtl/include/ao_sorter_defs.vh rtl/include/ao_sorter_defs.vh
dv/formal/sorter_merge/ao_sorter_merge_formal.sv
dv/formal/sorter_merge/ao_sorter_merge_tree_formal.sv
dv/formal/ao_formal_start.svh
