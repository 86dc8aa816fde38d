swr_refine_eval.sv
swr_refine_fit.sv
swr_refine.sv
