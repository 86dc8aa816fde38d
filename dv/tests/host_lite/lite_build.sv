// AP-lite build of the host testbench wrapper

`define SWR_TB_LITE
