swr_pkg.sv
swr_cfg_pkg.sv
