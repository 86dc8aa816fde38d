// Shared divider and multiplier test wrapper

module tb_common_arith (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        div0_valid,
    input  logic        div0_signed,
    input  logic [47:0] div0_a,
    input  logic [31:0] div0_b,
    output logic        div0_ready,
    output logic        div0_rsp,
    output logic [47:0] div0_q,
    output logic [47:0] div0_r,
    output logic        div0_err,
    input  logic        div1_valid,
    input  logic        div1_signed,
    input  logic [47:0] div1_a,
    input  logic [31:0] div1_b,
    output logic        div1_ready,
    output logic        div1_rsp,
    output logic [47:0] div1_q,
    output logic [47:0] div1_r,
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
  ) client0 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) client1 (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) shared (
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

  assign client0.req_valid = div0_valid;
  assign client0.req_signed = div0_signed;
  assign client0.a = div0_a;
  assign client0.b = div0_b;
  assign div0_ready = client0.req_ready;
  assign div0_rsp = client0.rsp_valid;
  assign div0_q = client0.r0;
  assign div0_r = client0.r1;
  assign div0_err = client0.rsp_err;

  assign client1.req_valid = div1_valid;
  assign client1.req_signed = div1_signed;
  assign client1.a = div1_a;
  assign client1.b = div1_b;
  assign div1_ready = client1.req_ready;
  assign div1_rsp = client1.rsp_valid;
  assign div1_q = client1.r0;
  assign div1_r = client1.r1;

  assign mult.req_valid = mul_valid;
  assign mult.req_signed = mul_signed;
  assign mult.a = mul_a;
  assign mult.b = mul_b;
  assign mul_ready = mult.req_ready;
  assign mul_rsp = mult.rsp_valid;
  assign mul_lo = mult.r0;
  assign mul_hi = mult.r1;

  swr_arith_arb u_arb (
      .clk    (clk),
      .rst_n  (rst_n),
      .client0(client0),
      .client1(client1),
      .server (shared)
  );

  swr_divider #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) u_divider (
      .clk  (clk),
      .rst_n(rst_n),
      .port (shared)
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
