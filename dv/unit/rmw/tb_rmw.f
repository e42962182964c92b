+incdir+dv/unit
rtl/ao_ram_1r1w.v
rtl/ao_rmw.v
dv/checkers/ao_rmw_checker.sv
dv/unit/rmw/tb_rmw.sv
