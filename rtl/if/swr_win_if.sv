// Host table window into a unit's RAM

interface swr_win_if #(
    parameter int unsigned AW = 16,
    parameter int unsigned DW = 32
) (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  // Request held until acknowledged; the unit serves its own traffic first
  logic           req;
  win_op_e        op;
  logic [AW-1:0]  addr;
  logic [DW-1:0]  wdata;
  logic           ack;
  logic [DW-1:0]  rdata;
  logic           err;

  modport host(output req, output op, output addr, output wdata, input ack, input rdata, input err);
  modport unit(input req, input op, input addr, input wdata, output ack, output rdata, output err);

endinterface
