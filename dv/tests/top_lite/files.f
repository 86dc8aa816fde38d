-F ../../../rtl/swr_ftm_lite.f
-F ../../../rtl/sim.f
lite_build.sv
../top_full/tb_top_full.sv
