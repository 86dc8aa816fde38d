swr_cir_power.sv
swr_fp_detect.sv
