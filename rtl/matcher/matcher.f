swr_matcher_pkg.sv
swr_matcher_emit.sv
swr_matcher_open.sv
swr_matcher_exec.sv
swr_matcher_issue.sv
swr_matcher_pipe.sv
swr_matcher_data.sv
swr_matcher_sweep.sv
swr_matcher_opens.sv
swr_matcher_table.sv
swr_matcher_store.sv
swr_matcher_slots.sv
swr_matcher.sv
