[tasks]
balance prove
cover   cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 140
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_motion_flow_formal ao_crc8.v ao_ram_1r1w.v ao_motion_screen.v ao_motion_format.v ao_motion_flow_formal.sv
prep -top ao_motion_flow_formal
opt -fast

[files]
rtl/ao_crc8.v
rtl/ao_ram_1r1w.v
rtl/ao_motion_screen.v
rtl/ao_motion_format.v
rtl/include/ao_motion_defs.vh rtl/include/ao_motion_defs.vh
dv/formal/motion_flow/ao_motion_flow_formal.sv
