-F ram/ram_models.f
checkers/swr_cir_power_chk.sv
checkers/swr_fifo_chk.sv
checkers/swr_fp_detect_chk.sv
checkers/swr_host_chk.sv
checkers/swr_host_counters_chk.sv
checkers/swr_host_table_chk.sv
checkers/swr_ifft_chk.sv
checkers/swr_ifft_stage_chk.sv
checkers/swr_ifft_turn_chk.sv
checkers/swr_ingest_chk.sv
checkers/swr_matcher_chk.sv
checkers/swr_ram_1r1w_chk.sv
checkers/swr_ram_sp_chk.sv
checkers/swr_refine_chk.sv
checkers/swr_sched_chk.sv
checkers/swr_timebase_chk.sv
