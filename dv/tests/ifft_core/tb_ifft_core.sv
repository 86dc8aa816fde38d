// IFFT test wrapper

module tb_ifft_core
  import swr_pkg::*;
(
    input  logic                     clk,
    input  logic                     rst_n,
    input  logic                     abort,
    input  logic                     in_valid,
    output logic                     in_ready,
    input  logic signed [TONE_W-1:0] in_re,
    input  logic signed [TONE_W-1:0] in_im,
    input  logic        [ IDX_W-1:0] in_idx,
    input  logic                     in_last,
    input  blk_info_t                in_info,
    output logic                     out_valid,
    input  logic                     out_ready,
    output logic signed [ CIR_W-1:0] out_re,
    output logic signed [ CIR_W-1:0] out_im,
    output logic        [ IDX_W-1:0] out_idx,
    output logic                     out_last,
    output blk_info_t                out_info,
    output logic                     busy
);

  swr_cplx_if #(
      .W(TONE_W)
  ) samples (
      .clk  (clk),
      .rst_n(rst_n)
  );

  swr_cplx_if #(
      .W(CIR_W)
  ) response (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign samples.valid = in_valid;
  assign samples.re = in_re;
  assign samples.im = in_im;
  assign samples.idx = in_idx;
  assign samples.last = in_last;
  assign samples.info = in_info;
  assign in_ready = samples.ready;

  assign out_valid = response.valid;
  assign out_re = response.re;
  assign out_im = response.im;
  assign out_idx = response.idx;
  assign out_last = response.last;
  assign out_info = response.info;
  assign response.ready = out_ready;

  swr_ifft u_ifft (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .in   (samples),
      .out  (response),
      .busy (busy)
  );

endmodule
