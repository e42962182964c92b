+incdir+dv/unit
+incdir+rtl/include
rtl/ao_sorter_merge_node.v
dv/checkers/ao_sorter_merge_node_checker.sv
dv/unit/sorter_merge_node/tb_sorter_merge_node.sv
