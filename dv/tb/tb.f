+incdir+rtl/include
+incdir+dv/tb
dv/checkers/ao_axil_port_checker.sv
dv/checkers/ao_recon_port_checker.sv
dv/tb/ao_accuracy_monitor.sv
dv/tb/ao_sys_if.sv
dv/tb/ao_axil_if.sv
dv/tb/ao_axi_if.sv
dv/tb/ao_stream_if.sv
dv/tb/ao_tb_pkg.sv
dv/tb/tb_top.sv
