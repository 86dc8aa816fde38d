swr_sched_pkg.sv
swr_sched.sv
