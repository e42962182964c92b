+incdir+rtl/include
rtl/ao_motion_rebin.v
dv/unit/motion_rebin/tb_motion_rebin.sv
