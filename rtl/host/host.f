swr_host_counters.sv
swr_host_regs.sv
swr_host_records.sv
swr_host_fifo.sv
swr_host_ring.sv
swr_host_table.sv
swr_host.sv
