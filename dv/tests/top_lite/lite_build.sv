// AP-lite build of the top-level testbench wrapper

`define SWR_TB_LITE
