// CIR power store read side

interface swr_cir_rd_if (
    input logic clk,
    input logic rst_n
);

  import swr_pkg::*;

  localparam int unsigned SUPER_ENTRIES = 8;
  localparam int unsigned BLOCK_AW = $clog2(BLK_MAX_ENTRIES);

  // Chain summary, held until the reader releases the chain
  logic                                     sum_valid;
  cir_summary_t                             sum;
  logic                                     release_chain;

  // Super-block maxima, valid with the summary
  logic         [SUPER_ENTRIES-1:0][PWR_W-1:0] super_max;

  // Power RAM read, data one cycle after the request
  logic                                     pwr_rd_en;
  logic         [        IDX_W-1:0]         pwr_rd_addr;
  logic         [        PWR_W-1:0]         pwr_rd_data;

  // Block-maximum table read, data one cycle after the request
  logic                                     bmax_rd_en;
  logic         [     BLOCK_AW-1:0]         bmax_rd_addr;
  logic         [        PWR_W-1:0]         bmax_rd_data;

  modport store(output sum_valid, output sum, input release_chain, output super_max,
                input pwr_rd_en, input pwr_rd_addr, output pwr_rd_data,
                input bmax_rd_en, input bmax_rd_addr, output bmax_rd_data);
  modport reader(input sum_valid, input sum, output release_chain, input super_max,
                 output pwr_rd_en, output pwr_rd_addr, input pwr_rd_data,
                 output bmax_rd_en, output bmax_rd_addr, input bmax_rd_data);

endinterface
