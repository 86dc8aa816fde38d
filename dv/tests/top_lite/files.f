-F ../../../rtl/swr_ftm_lite.f
-F ../../../rtl/sim.f
tb_top_lite.sv
