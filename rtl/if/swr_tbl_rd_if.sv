// Read port of the host's calibration and tone-map table

interface swr_tbl_rd_if (
    input logic clk,
    input logic rst_n
);

  import swr_cfg_pkg::*;

  // Request held until granted; the word follows a fixed TBL_RD_LATENCY cycles after the grant
  logic                 req;
  logic [TBL_AW-1:0]    index;
  logic                 gnt;
  logic                 rvalid;
  /* verilator lint_off UNUSEDSIGNAL */  // each client takes the fields of its own entries
  logic [TBL_DW-1:0]    rdata;
  /* verilator lint_on UNUSEDSIGNAL */

  modport client(output req, output index, input gnt, input rvalid, input rdata);
  modport store(input req, input index, output gnt, output rvalid, output rdata);

endinterface
