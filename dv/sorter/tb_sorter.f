+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/sorter
dv/tb/ao_sys_if.sv
dv/tb/ao_axil_if.sv
dv/tb/ao_stream_if.sv
dv/sorter/ao_sorter_single_if.sv
dv/checkers/ao_axil_port_checker.sv
dv/sorter/ao_sorter_port_checker.sv
dv/sorter/ao_sorter_tb_pkg.sv
dv/sorter/tb_sorter.sv
