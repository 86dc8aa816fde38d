// AP-lite build of the scheduler test wrapper

`define SWR_TB_LITE
