+incdir+dv/unit
+incdir+rtl/include
rtl/ao_axil_slave.v
rtl/ao_regs.v
rtl/ao_control.v
dv/checkers/ao_regs_checker.sv
dv/checkers/ao_axil_slave_checker.sv
dv/checkers/ao_control_checker.sv
dv/unit/regs_control/tb_regs_control.sv
