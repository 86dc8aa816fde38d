-F ../../../rtl/swr_ftm_full.f
-F ../../../rtl/sim.f
tb_top_perf.sv
