-F sim.f
checkers/swr_rtt_avg_chk.sv
