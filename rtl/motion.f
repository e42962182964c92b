+incdir+rtl/include
rtl/ao_reset_sync.v
rtl/ao_ram_1r1w.v
rtl/ao_crc8.v
rtl/ao_axil_slave.v
rtl/ao_motion_delay.v
rtl/ao_motion_sat.v
rtl/ao_motion_mul.v
rtl/ao_motion_cordic.v
rtl/ao_motion_rcp_rom.v
rtl/ao_motion_rsq_rom.v
rtl/ao_motion_recip.v
rtl/ao_motion_sqrt.v
rtl/ao_motion_screen.v
rtl/ao_motion_pose_matrix.v
rtl/ao_motion_pose.v
rtl/ao_motion_endpoint.v
rtl/ao_motion_intersect.v
rtl/ao_motion_rebin.v
rtl/ao_motion_format.v
rtl/ao_motion_regs.v
rtl/ao_motion.v
