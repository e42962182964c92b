+incdir+rtl/include
rtl/ao_sorter_pair.v
dv/unit/sorter_pair/tb_sorter_pair.sv
