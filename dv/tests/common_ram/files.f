-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
tb_common_ram.sv
