-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/if/if.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
-F ../../../rtl/refine/refine.f
../../../rtl/checkers/swr_refine_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
../../tb/tb_cal_store.sv
tb_refine_unit.sv
