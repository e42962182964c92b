+incdir+rtl/include
dv/checkers/ao_motion_screen_checker.sv
dv/checkers/ao_motion_pose_checker.sv
dv/checkers/ao_motion_endpoint_checker.sv
dv/checkers/ao_motion_intersect_checker.sv
dv/checkers/ao_motion_rebin_checker.sv
dv/checkers/ao_motion_format_checker.sv
dv/checkers/ao_motion_regs_checker.sv
dv/checkers/ao_motion_checker.sv
dv/checkers/ao_axil_slave_checker.sv
dv/checkers/ao_ram_1r1w_checker.sv
