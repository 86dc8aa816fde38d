../../../rtl/pkg/swr_pkg.sv
../../../rtl/pkg/swr_cfg_pkg.sv
../../../rtl/pkg/swr_reg_pkg.sv
../../../rtl/if/swr_win_if.sv
../../../rtl/if/swr_cal_if.sv
../../../rtl/if/swr_tbl_rd_if.sv
../../../rtl/if/swr_vr_if.sv
../../../rtl/if/swr_credit_if.sv
../../../rtl/common/swr_ram_sp.sv
../../../rtl/common/swr_ram_1r1w.sv
../../../rtl/common/swr_fifo_ram.sv
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/host/host.f
../../../rtl/timebase/swr_timebase_cal.sv
../../../rtl/checkers/swr_host_chk.sv
../../../rtl/checkers/swr_host_counters_chk.sv
../../../rtl/checkers/swr_host_table_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
lite_build.sv
../host_full/tb_host_full.sv
