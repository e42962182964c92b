+incdir+rtl/include
rtl/ao_motion_mul.v
rtl/ao_motion_delay.v
rtl/ao_motion_cordic.v
rtl/ao_motion_rebin.v
dv/checkers/ao_motion_rebin_checker.sv
dv/unit/motion_rebin/tb_motion_rebin.sv
