// CIR power test wrapper

module tb_cir_power
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      abort,
    input  logic        [  IDX_W-1:0] tail_start,
    input  logic        [        3:0] tail_log2len,
    input  logic                      in_valid,
    output logic                      in_ready,
    input  logic signed [  CIR_W-1:0] in_re,
    input  logic signed [  CIR_W-1:0] in_im,
    input  logic        [  IDX_W-1:0] in_idx,
    input  logic                      in_last,
    input  logic        [  TAG_W-1:0] in_tag,
    input  logic        [   BW_W-1:0] in_bw,
    input  logic        [LOG2N_W-1:0] in_log2n,
    input  logic        [CHAIN_W-1:0] in_chain,
    input  logic                      in_last_chain,
    input  logic                      in_sat,
    input  logic                      in_ovf,
    input  logic        [ BEXP_W-1:0] in_bexp,
    input  logic                      in_zoom,
    output logic                      sum_valid,
    output logic        [  TAG_W-1:0] sum_tag,
    output logic        [   BW_W-1:0] sum_bw,
    output logic        [CHAIN_W-1:0] sum_chain,
    output logic                      sum_last_chain,
    output logic        [LOG2N_W-1:0] sum_log2n,
    output logic        [ BEXP_W-1:0] sum_bexp,
    output logic                      sum_sat,
    output logic                      sum_ovf,
    output logic        [  PWR_W-1:0] sum_peak_pwr,
    output logic        [  IDX_W-1:0] sum_peak_idx,
    output logic        [  PWR_W-1:0] sum_noise_pwr,
    input  logic                      release_chain,
    input  logic                      pwr_rd_en,
    input  logic        [  IDX_W-1:0] pwr_rd_addr,
    output logic        [  PWR_W-1:0] pwr_rd_data,
    input  logic                      bmax_rd_en,
    input  logic        [        5:0] bmax_rd_addr,
    output logic        [  PWR_W-1:0] bmax_rd_data,
    output logic        [8*PWR_W-1:0] super_max
);

  swr_cplx_if #(
      .W(CIR_W)
  ) cir (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cir_rd_if store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cir_cfg_t cfg;
  cir_summary_t summary;

  assign summary = store.sum;

  assign cfg.tail_start = tail_start;
  assign cfg.tail_log2len = tail_log2len;

  assign cir.valid = in_valid;
  assign in_ready = cir.ready;
  assign cir.re = in_re;
  assign cir.im = in_im;
  assign cir.idx = in_idx;
  assign cir.last = in_last;

  always_comb begin
    cir.info = '0;
    cir.info.tag = in_tag;
    cir.info.bw = bw_e'(in_bw);
    cir.info.log2n = in_log2n;
    cir.info.chain = in_chain;
    cir.info.last_chain = in_last_chain;
    cir.info.sat = in_sat;
    cir.info.ovf = in_ovf;
    cir.info.bexp = in_bexp;
    cir.info.zoom = in_zoom;
  end

  assign sum_valid = store.sum_valid;
  assign sum_tag = summary.tag;
  assign sum_bw = summary.bw;
  assign sum_chain = summary.chain;
  assign sum_last_chain = summary.last_chain;
  assign sum_log2n = summary.log2n;
  assign sum_bexp = summary.bexp;
  assign sum_sat = summary.sat;
  assign sum_ovf = summary.ovf;
  assign sum_peak_pwr = summary.peak_pwr;
  assign sum_peak_idx = summary.peak_idx;
  assign sum_noise_pwr = summary.noise_pwr;
  assign store.release_chain = release_chain;
  assign store.pwr_rd_en = pwr_rd_en;
  assign store.pwr_rd_addr = pwr_rd_addr;
  assign pwr_rd_data = store.pwr_rd_data;
  assign store.bmax_rd_en = bmax_rd_en;
  assign store.bmax_rd_addr = bmax_rd_addr;
  assign bmax_rd_data = store.bmax_rd_data;
  assign super_max = store.super_max;

  // The fine port stays idle here
  swr_fine_if fine (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign fine.en = 1'b0;
  assign fine.we = 1'b0;
  assign fine.addr = '0;
  assign fine.wdata = '0;

  swr_cir_power u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cfg  (cfg),
      .in   (cir),
      .rd   (store),
      .fine (fine)
  );

endmodule
