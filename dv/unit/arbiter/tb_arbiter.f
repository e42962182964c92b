+incdir+dv/unit
rtl/ao_arbiter.v
dv/checkers/ao_arbiter_checker.sv
dv/unit/arbiter/tb_arbiter.sv
