[tasks]
slot         prove abstract slot_read
bounded      prove_bmc real
cover_slot   cover abstract slot_read
cover_real   cover real
engine_fwd   prove_engine fwd
engine_bwd   prove_engine bwd
cover_engine_fwd cover fwd
cover_engine_bwd cover bwd
bound_fwd    prove_bound fwd_bound
bound_bwd    prove_bound bwd_bound
complete     prove_complete abstract complete_read
cover_complete cover abstract complete_read

[options]
prove: mode prove
prove: depth 10
prove_bmc: mode bmc
prove_engine: mode prove
prove_engine: depth 8
prove_bmc: depth 20
prove_bound: mode prove
prove_bound: depth 8
prove_complete: mode prove
prove_complete: depth 8
cover: mode cover
cover: depth 40
timeout 900

[engines]
prove: smtbmc bitwuzla
prove_bmc: abc bmc3
prove_engine: smtbmc bitwuzla
cover: smtbmc yices
prove_bound: smtbmc bitwuzla
prove_complete: smtbmc bitwuzla

[script]
slot_read: read_slang -I rtl/include -G ABSTRACT=1 --top ao_lane_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_fsum.v ao_lane_scale.v ao_lane.v ao_lane_formal.sv
complete_read: read_slang -I rtl/include -G ABSTRACT=1 -G COMPLETE=1 --top ao_lane_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_fsum.v ao_lane_scale.v ao_lane.v ao_lane_formal.sv
fwd: read_slang -I rtl/include -G BACKWARD=0 --top ao_lane_engine_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_engine_formal.sv
bwd: read_slang -I rtl/include -G BACKWARD=1 --top ao_lane_engine_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_engine_formal.sv
fwd_bound: read_slang -I rtl/include -G BACKWARD=0 -G BOUND=1 --top ao_lane_engine_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_engine_formal.sv
bwd_bound: read_slang -I rtl/include -G BACKWARD=1 -G BOUND=1 --top ao_lane_engine_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_engine_formal.sv
real: read_slang -I rtl/include -G ABSTRACT=0 --top ao_lane_formal ao_tof_table.v ao_stepper.v ao_lane_fifo.v ao_lane_issue.v ao_lane_inc.v ao_lane_fsum.v ao_lane_scale.v ao_lane.v ao_lane_formal.sv
prep
cutpoint w:*stepper.stp_out_mask w:*stepper.stp_out_bank w:*stepper.stp_out_addr w:*stepper.stp_out_weight
abstract: cutpoint w:u_dut.u_inc.inc_mask w:u_dut.u_inc.inc_all
real: cutpoint w:u_dut.u_inc.inc_mask w:u_dut.u_inc.inc_all
bwd: cutpoint w:g_backward.u_inc.inc_mask w:g_backward.u_inc.inc_all
bwd_bound: cutpoint w:g_backward.u_inc.inc_mask w:g_backward.u_inc.inc_all
abstract: cutpoint w:u_dut.g_fwd.stp_ready w:u_dut.bwd_stp_ready w:u_dut.lan_img_valid w:u_dut.lan_img_entry
abstract: cutpoint w:u_dut.fwd_done_valid w:u_dut.fwd_done_tag w:u_dut.fwd_done_last
abstract: cutpoint w:u_dut.bwd_done_valid w:u_dut.bwd_done_tag w:u_dut.bwd_done_last
memory_map
opt_clean
dffunmap
splitcells
opt_clean
techmap
opt -fast

[files]
rtl/ao_tof_table.v
rtl/ao_stepper.v
rtl/ao_lane_fifo.v
rtl/ao_lane_issue.v
rtl/ao_lane_inc.v
rtl/ao_lane_fsum.v
rtl/ao_lane_scale.v
rtl/ao_lane.v
rtl/include/ao_defs.vh rtl/include/ao_defs.vh
dv/formal/lane/ao_lane_formal.sv
dv/formal/lane/ao_lane_engine_formal.sv
