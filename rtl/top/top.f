-F ../swr_ftm_full.f
swr_ftm_lite.sv
-F ../sim_full.f
