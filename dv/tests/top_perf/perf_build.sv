// Latency build of the AP-full top-level testbench wrapper

`define SWR_TB_PERF
