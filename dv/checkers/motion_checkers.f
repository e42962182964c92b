+incdir+rtl/include
dv/checkers/ao_motion_endpoint_checker.sv
dv/checkers/ao_motion_intersect_checker.sv
dv/checkers/ao_motion_rebin_checker.sv
dv/checkers/ao_motion_screen_checker.sv
dv/checkers/ao_motion_pose_checker.sv
dv/checkers/ao_motion_format_checker.sv
dv/checkers/ao_motion_checker.sv
