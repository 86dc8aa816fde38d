-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
../../../rtl/checkers/swr_fifo_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
tb_common_fifo.sv
