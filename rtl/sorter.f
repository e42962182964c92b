+incdir+rtl/include
rtl/ao_reset_sync.v
rtl/ao_ram_1r1w.v
rtl/ao_crc8.v
rtl/ao_sorter_input.v
rtl/ao_sorter_merge_node.v
rtl/ao_sorter_merge.v
rtl/ao_sorter_queue.v
rtl/ao_sorter_window.v
rtl/ao_sorter_delayed.v
rtl/ao_sorter_pair.v
rtl/ao_sorter_format.v
rtl/ao_axil_slave.v
rtl/ao_sorter_regs.v
rtl/ao_sorter.v
