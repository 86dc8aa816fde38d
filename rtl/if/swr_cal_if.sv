// Host access to the TX calibration table

interface swr_cal_if (
    input logic clk,
    input logic rst_n
);

  import swr_cfg_pkg::*;

  localparam int unsigned INDEX_W = $clog2(CAL_ENTRIES);

  // Request held until acknowledged. A write changes the bytes whose wstrb bit is set.
  logic               req;
  logic               write;
  logic [INDEX_W-1:0] index;
  logic [  CAL_W-1:0] wdata;
  logic [        1:0] wstrb;
  logic               ack;
  logic [  CAL_W-1:0] rdata;

  modport host(
      output req,
      output write,
      output index,
      output wdata,
      output wstrb,
      input ack,
      input rdata
  );
  modport store(
      input req,
      input write,
      input index,
      input wdata,
      input wstrb,
      output ack,
      output rdata
  );

endinterface
