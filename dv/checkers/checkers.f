+incdir+rtl/include
dv/checkers/ao_arbiter_checker.sv
dv/checkers/ao_axil_slave_checker.sv
dv/checkers/ao_control_checker.sv
dv/checkers/ao_fnorm_checker.sv
dv/checkers/ao_hostmem_checker.sv
dv/checkers/ao_lane_checker.sv
dv/checkers/ao_ram_1r1w_checker.sv
dv/checkers/ao_ratio_checker.sv
dv/checkers/ao_regs_checker.sv
dv/checkers/ao_rmw_checker.sv
dv/checkers/ao_screen_checker.sv
dv/checkers/ao_setup_checker.sv
dv/checkers/ao_sweep_checker.sv
