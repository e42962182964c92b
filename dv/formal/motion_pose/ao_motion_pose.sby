[tasks]
bank  prove
cover cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_motion_pose_formal ao_crc8.v ao_motion_pose_matrix.v ao_motion_pose.v ao_motion_pose_formal.sv
cutpoint w:*u_matrix.pm_matrix_s6* w:*u_matrix.pm_norm_s6*
prep -top ao_motion_pose_formal
memory_map
opt -fast

[files]
rtl/ao_crc8.v
rtl/ao_motion_pose_matrix.v
rtl/ao_motion_pose.v
rtl/include/ao_motion_defs.vh rtl/include/ao_motion_defs.vh
dv/formal/motion_pose/ao_motion_pose_formal.sv
