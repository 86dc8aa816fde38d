-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/if/if.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
-F ../../../rtl/cir/cir.f
../../../rtl/checkers/swr_cir_power_chk.sv
../../../rtl/checkers/swr_fp_detect_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
../../tb/tb_cal_store.sv
tb_fpdet_path.sv
