swr_arith_if.sv
swr_cal_if.sv
swr_cir_rd_if.sv
swr_cmul_if.sv
swr_cplx_if.sv
swr_fine_if.sv
swr_credit_if.sv
swr_ftab_join_if.sv
swr_ftab_meas_if.sv
swr_replay_if.sv
swr_vr_if.sv
swr_win_if.sv
swr_xchg_if.sv
swr_tbl_rd_if.sv
