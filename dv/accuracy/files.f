-F ../../rtl/pkg/pkg.f
-F ../../rtl/if/if.f
-F ../../rtl/ram/ram_models.f
-F ../../rtl/common/common.f
-F ../../rtl/refine/refine.f
../../rtl/checkers/swr_refine_chk.sv
../tests/refine_unit/tb_refine_unit.sv
