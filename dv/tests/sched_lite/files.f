-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/if/if.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
-F ../../../rtl/sched/sched.f
../../../rtl/checkers/swr_sched_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
lite_build.sv
../sched_unit/tb_sched_unit.sv
