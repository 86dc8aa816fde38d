// Shared sequential divider or multiplier port

interface swr_arith_if #(
    parameter int unsigned AW = 48,
    parameter int unsigned BW = 32,
    parameter int unsigned RW = 48
) (
    input logic clk,
    input logic rst_n
);

  // Operands, held until accepted
  logic                 req_valid;
  logic                 req_ready;
  logic                 req_signed;
  logic [AW-1:0]        a;
  logic [BW-1:0]        b;

  // Result pulse; quotient and remainder for the divider, product for the multiplier
  logic                 rsp_valid;
  logic [RW-1:0]        r0;
  logic [RW-1:0]        r1;
  logic                 rsp_err;

  modport client(output req_valid, output req_signed, output a, output b, input req_ready,
                 input rsp_valid, input r0, input r1, input rsp_err);
  modport server(input req_valid, input req_signed, input a, input b, output req_ready,
                 output rsp_valid, output r0, output r1, output rsp_err);

endinterface
