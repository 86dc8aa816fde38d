-F ../../rtl/swr_ftm_lite.f
-F ../../rtl/sim.f
../tests/top_lite/lite_build.sv
../tests/top_full/tb_top_full.sv
