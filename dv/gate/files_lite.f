-F ../../rtl/ram/ram_models.f
../tests/top_lite/tb_top_lite.sv
