+incdir+rtl/include
rtl/ao_reset_sync.v
rtl/ao_ram_1r1w.v
rtl/ao_fnorm.v
rtl/ao_fmul.v
rtl/ao_recip.v
rtl/ao_recip_seed_rom.v
rtl/ao_length_rom.v
rtl/ao_axil_slave.v
rtl/ao_regs.v
rtl/ao_crc8.v
rtl/ao_screen.v
rtl/ao_setup_mul.v
rtl/ao_setup_carry.v
rtl/ao_setup_endpoint.v
rtl/ao_setup_axis.v
rtl/ao_setup_recip.v
rtl/ao_setup_clip.v
rtl/ao_setup_slope.v
rtl/ao_setup_length.v
rtl/ao_setup_window.v
rtl/ao_setup_record.v
rtl/ao_setup.v
rtl/ao_control.v
rtl/ao_stepper.v
rtl/ao_tof_table.v
rtl/ao_lane_fifo.v
rtl/ao_lane_issue.v
rtl/ao_lane_inc.v
rtl/ao_lane_fsum.v
rtl/ao_lane_scale.v
rtl/ao_lane.v
rtl/ao_arbiter.v
rtl/ao_rmw.v
rtl/ao_sweep_update.v
rtl/ao_sweep_sens.v
rtl/ao_sweep.v
rtl/ao_hostmem.v
rtl/ao_sens.v
