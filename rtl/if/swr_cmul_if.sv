// Borrowed complex multiplier

interface swr_cmul_if #(
    parameter int unsigned AW = 18,
    parameter int unsigned BW = 18,
    parameter int unsigned PW = 37
) (
    input logic clk,
    input logic rst_n
);

  // Granted while the measurement path is in its fit phase
  logic                  grant;

  // Fixed-latency pipeline, no backpressure
  logic                  in_valid;
  logic signed [AW-1:0]  a_re;
  logic signed [AW-1:0]  a_im;
  logic signed [BW-1:0]  b_re;
  logic signed [BW-1:0]  b_im;
  logic                  out_valid;
  logic signed [PW-1:0]  p_re;
  logic signed [PW-1:0]  p_im;

  modport owner(output grant, input in_valid, input a_re, input a_im, input b_re, input b_im,
                output out_valid, output p_re, output p_im);
  modport user(input grant, output in_valid, output a_re, output a_im, output b_re, output b_im,
               input out_valid, input p_re, input p_im);

endinterface
