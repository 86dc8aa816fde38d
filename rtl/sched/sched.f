swr_sched_pkg.sv
swr_sched_ram.sv
swr_sched_decide.sv
swr_sched_head.sv
swr_sched.sv
