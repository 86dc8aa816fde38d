swr_ingest_sine_rom.sv
swr_ingest_taper_rom.sv
swr_ingest_cmul.sv
swr_ingest_admit.sv
swr_ingest_walk.sv
swr_ingest_coef.sv
swr_ingest_out.sv
swr_ingest.sv
