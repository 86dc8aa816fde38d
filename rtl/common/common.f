swr_ram_sp.sv
swr_ram_1r1w.sv
swr_fifo.sv
swr_fifo_ram.sv
swr_mult_seq.sv
