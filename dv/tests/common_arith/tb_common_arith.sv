// Divider and multiplier test wrapper

module tb_common_arith (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        div_valid,
    input  logic        div_signed,
    input  logic [47:0] div_a,
    input  logic [31:0] div_b,
    output logic        div_ready,
    output logic        div_rsp,
    output logic [47:0] div_q,
    output logic [47:0] div_r,
    output logic        div_err,
    input  logic        mul_valid,
    input  logic        mul_signed,
    input  logic [47:0] mul_a,
    input  logic [31:0] mul_b,
    output logic        mul_ready,
    output logic        mul_rsp,
    output logic [47:0] mul_lo,
    output logic [47:0] mul_hi
);

  swr_arith_if #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) div (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) mult (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign div.req_valid = div_valid;
  assign div.req_signed = div_signed;
  assign div.a = div_a;
  assign div.b = div_b;
  assign div_ready = div.req_ready;
  assign div_rsp = div.rsp_valid;
  assign div_q = div.r0;
  assign div_r = div.r1;
  assign div_err = div.rsp_err;

  assign mult.req_valid = mul_valid;
  assign mult.req_signed = mul_signed;
  assign mult.a = mul_a;
  assign mult.b = mul_b;
  assign mul_ready = mult.req_ready;
  assign mul_rsp = mult.rsp_valid;
  assign mul_lo = mult.r0;
  assign mul_hi = mult.r1;

  swr_divider #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) u_divider (
      .clk  (clk),
      .rst_n(rst_n),
      .port (div)
  );

  swr_mult_seq #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) u_mult (
      .clk  (clk),
      .rst_n(rst_n),
      .port (mult)
  );

endmodule
