// Complex sample stream

interface swr_cplx_if #(
    parameter int unsigned W = 16
) (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  logic                    valid;
  logic                    ready;
  logic signed [W-1:0]     re;
  logic signed [W-1:0]     im;
  logic [IDX_W-1:0]        idx;
  logic                    last;
  blk_info_t               info;

  modport src(output valid, output re, output im, output idx, output last, output info, input ready);
  modport dst(input valid, input re, input im, input idx, input last, input info, output ready);
  modport mon(input valid, input re, input im, input idx, input last, input info, input ready);

endinterface
