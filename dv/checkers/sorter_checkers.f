+incdir+rtl/include
dv/checkers/ao_sorter_queue_checker.sv
dv/checkers/ao_sorter_window_checker.sv
dv/checkers/ao_sorter_delayed_checker.sv
dv/checkers/ao_sorter_pair_checker.sv
dv/checkers/ao_sorter_format_checker.sv
dv/checkers/ao_sorter_input_checker.sv
dv/checkers/ao_sorter_merge_node_checker.sv
dv/checkers/ao_sorter_merge_checker.sv
dv/checkers/ao_sorter_regs_checker.sv
dv/checkers/ao_axil_slave_checker.sv
