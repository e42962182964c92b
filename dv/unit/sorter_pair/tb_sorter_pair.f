+incdir+dv/unit
+incdir+rtl/include
rtl/ao_sorter_pair.v
dv/checkers/ao_sorter_pair_checker.sv
dv/unit/sorter_pair/tb_sorter_pair.sv
