[tasks]
cover_floor_zero
floor

[options]
cover_floor_zero: mode cover
cover_floor_zero: depth 36
floor: mode prove
timeout 900

[engines]
cover_floor_zero: smtbmc yices
floor: abc pdr

[script]
floor: read_slang -I . --top ao_floor_formal ao_axil_slave.v ao_regs.v ao_floor_formal.sv
floor: prep -top ao_floor_formal
~floor: read_slang -I . --top ao_ratio -G LANES=2 ao_ratio.v ao_fmul.v ao_recip.v ao_recip_seed_rom.v ao_fnorm.v
~floor: hierarchy -top ao_ratio
~floor: proc
~floor: flatten
~floor: rename ao_ratio ao_ratio_ref
~floor: design -stash ref
~floor: exec -expect-return 0 -- sed -E 's/^(module[[:blank:]]+ao_fnorm)([[:blank:]])/\1_core\2/' ao_fnorm.v > ao_fnorm_core.v
~floor: read_slang -I . -D AO_FNORM_FREE --top ao_ratio -G LANES=2 ao_ratio.v ao_fmul.v ao_recip.v ao_recip_seed_rom.v ao_fnorm_core.v ao_fnorm_free.sv
~floor: hierarchy -top ao_ratio
~floor: proc
~floor: flatten
~floor: setundef -undriven -anyseq
~floor: rename ao_ratio ao_ratio_free
~floor: design -stash free
~floor: design -copy-from ref -as ao_ratio_ref ao_ratio_ref
~floor: design -copy-from free -as ao_ratio_free ao_ratio_free
cover_floor_zero: read_verilog -sv -formal ao_fnorm_zero_formal.sv
~floor: prep -top ao_fnorm_zero_formal
memory_map
async2sync
techmap
opt -fast
setundef -zero
~floor: setundef -zero -init

[files]
rtl/ao_ratio.v
rtl/ao_fmul.v
rtl/ao_recip.v
rtl/ao_recip_seed_rom.v
rtl/ao_fnorm.v
rtl/ao_axil_slave.v
rtl/ao_regs.v
rtl/include/ao_defs.vh
rtl/include/ao_size_formal.vh
dv/formal/fnorm_zero/ao_fnorm_free.sv
dv/formal/fnorm_zero/ao_fnorm_zero_formal.sv
dv/formal/fnorm_zero/ao_floor_formal.sv
dv/formal/ao_formal_start.svh
