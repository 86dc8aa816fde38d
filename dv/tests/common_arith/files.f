-F ../../../rtl/pkg/pkg.f
../../../rtl/if/swr_arith_if.sv
-F ../../../rtl/common/common.f
../../../rtl/common/swr_divider.sv
tb_common_arith.sv
