-F ../../../rtl/pkg/pkg.f
-F ../../../rtl/if/if.f
-F ../../../rtl/ram/ram_models.f
-F ../../../rtl/common/common.f
-F ../../../rtl/ifft/ifft.f
../../../rtl/checkers/swr_ifft_chk.sv
../../../rtl/checkers/swr_ifft_stage_chk.sv
../../../rtl/checkers/swr_ifft_turn_chk.sv
../../../rtl/checkers/swr_ram_1r1w_chk.sv
../../../rtl/checkers/swr_ram_sp_chk.sv
tb_ifft_core.sv
