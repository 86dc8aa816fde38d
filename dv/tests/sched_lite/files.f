-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/if/if.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
-F ../../../rtl/sched/sched.f
../../../rtl/checkers/swr_sched_chk.sv
tb_sched_lite.sv
