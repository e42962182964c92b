+incdir+rtl/include
rtl/ao_motion_intersect.v
dv/unit/motion_intersect/tb_motion_intersect.sv
