../common/swr_divider.sv
swr_rtt_calc.sv
swr_rtt_insert.sv
swr_rtt_close.sv
swr_rtt_avg.sv
