-F ../../rtl/swr_ftm_lite.f
-F ../../rtl/sim.f
../tests/top_lite/tb_top_lite.sv
