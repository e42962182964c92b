+incdir+rtl/include
rtl/ao_motion_mul.v
rtl/ao_motion_delay.v
rtl/ao_motion_sat.v
rtl/ao_motion_rsq_rom.v
rtl/ao_motion_sqrt.v
rtl/ao_motion_rcp_rom.v
rtl/ao_motion_recip.v
rtl/ao_motion_intersect.v
dv/checkers/ao_motion_intersect_checker.sv
dv/unit/motion_intersect/tb_motion_intersect.sv
