-F ../../rtl/ram/ram_models.f
../tests/top_lite/lite_build.sv
../tests/top_full/tb_top_full.sv
