-F ../../../rtl/swr_ftm_full.f
-F ../../../rtl/sim_full.f
perf_build.sv
../top_full/tb_top_full.sv
