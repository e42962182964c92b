[tasks]
forward      prove recon
forward_sens prove sens
cover        cover recon
cover_sens   cover sens

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 900

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
recon: read_slang -I rtl/include -G SENS=0 --top ao_screen_formal ao_crc8.v ao_screen.v ao_screen_formal.sv
sens: read_slang -I rtl/include -G SENS=1 --top ao_screen_formal ao_crc8.v ao_screen.v ao_screen_formal.sv
prep -top ao_screen_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_crc8.v
rtl/ao_screen.v
rtl/include/ao_defs.vh rtl/include/ao_defs.vh
dv/formal/screen/ao_screen_formal.sv
dv/formal/ao_formal_start.svh
