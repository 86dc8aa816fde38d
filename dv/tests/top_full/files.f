-F ../../../rtl/swr_ftm_full.f
-F ../../../rtl/sim_full.f
tb_top_full.sv
