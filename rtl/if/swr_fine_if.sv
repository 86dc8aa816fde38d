// Fine response port into the power RAM

interface swr_fine_if #(
    parameter int unsigned AW = 7,
    parameter int unsigned W  = 36
) (
    input logic clk,
    input logic rst_n
);

  // One access a cycle, read data one cycle after the request
  logic          en;
  logic          we;
  logic [AW-1:0] addr;
  logic [ W-1:0] wdata;
  logic [ W-1:0] rdata;

  modport store(input en, input we, input addr, input wdata, output rdata);
  modport user(output en, output we, output addr, output wdata, input rdata);

endinterface
