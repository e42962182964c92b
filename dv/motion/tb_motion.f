+incdir+rtl/include
+incdir+dv/tb
+incdir+dv/motion
dv/tb/ao_sys_if.sv
dv/tb/ao_axil_if.sv
dv/tb/ao_stream_if.sv
dv/checkers/ao_axil_port_checker.sv
dv/motion/ao_motion_port_checker.sv
dv/motion/ao_motion_tb_pkg.sv
dv/motion/tb_motion.sv
