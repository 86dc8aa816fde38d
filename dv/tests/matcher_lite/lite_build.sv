// Responder-only build of the matcher test wrapper

`define SWR_TB_LITE
