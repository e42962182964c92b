[tasks]
forward prove
cover

[options]
prove: mode prove
prove: depth 6
cover: mode cover
cover: depth 16
timeout 300

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -I rtl/include --top ao_screen_formal ao_screen.v ao_screen_formal.sv
prep -top ao_screen_formal
memory_map
techmap
opt -fast

[files]
rtl/ao_screen.v
rtl/include/ao_defs.vh rtl/include/ao_defs.vh
dv/formal/screen/ao_screen_formal.sv
