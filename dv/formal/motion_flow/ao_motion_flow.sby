[tasks]
balance    prove
cover      covers
cover_full covers

[options]
prove: mode prove
prove: depth 4
covers: mode cover
cover: depth 16
cover_full: depth 140
cover_full: skip 132
timeout 900

[engines]
prove: smtbmc bitwuzla
covers: smtbmc yices

[script]
~cover_full: read_slang -I rtl/include --top ao_motion_flow_formal ao_crc8.v ao_ram_1r1w.v ao_motion_screen.v ao_motion_format.v ao_motion_flow_formal.sv
cover_full: read_slang -I rtl/include -D AO_FLOW_NO_TRACK --top ao_motion_flow_formal ao_crc8.v ao_ram_1r1w.v ao_motion_screen.v ao_motion_format.v ao_motion_flow_formal.sv
cover_full: cutpoint w:*u_fifo*rd_word_s1* w:*u_crc.crc_value*
prep -top ao_motion_flow_formal
cover_full: opt_mem
opt -fast

[files]
rtl/ao_crc8.v
rtl/ao_ram_1r1w.v
rtl/ao_motion_screen.v
rtl/ao_motion_format.v
rtl/include/ao_motion_defs.vh rtl/include/ao_motion_defs.vh
dv/formal/motion_flow/ao_motion_flow_formal.sv
