// Complex multiplier shared with the fit

module swr_ingest_cmul #(
    localparam int unsigned OP_W   = 18,
    localparam int unsigned PROD_W = 2 * OP_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic grant,

    input logic                    own_valid,
    input logic signed [ OP_W-1:0] own_a_re,
    input logic signed [ OP_W-1:0] own_a_im,
    input logic signed [ OP_W-1:0] own_b_re,
    input logic signed [ OP_W-1:0] own_b_im,

    output logic                     own_out_valid,
    output logic signed [PROD_W-1:0] prod_re,
    output logic signed [PROD_W-1:0] prod_im,

    swr_cmul_if.owner lend
);

  localparam int unsigned PART_W = 2 * OP_W;

  logic [2:0] valid_pipe;
  logic [2:0] lent_pipe;
  localparam int unsigned LOW_W = OP_W / 2;
  localparam int unsigned HIGH_W = OP_W - LOW_W;
  localparam int unsigned LOW_PART_W = OP_W + LOW_W + 1;
  localparam int unsigned HIGH_PART_W = OP_W + HIGH_W;

  typedef struct packed {
    logic signed [HIGH_PART_W-1:0] high;
    logic signed [LOW_PART_W-1:0]  low;
  } split_t;

  logic signed [OP_W-1:0] a_re;
  logic signed [OP_W-1:0] a_im;
  logic signed [OP_W-1:0] b_re;
  logic signed [OP_W-1:0] b_im;
  split_t re_re_split;
  split_t im_im_split;
  split_t re_im_split;
  split_t im_re_split;

  // An 18 x 18 product does not fit one cycle, so each is split on the second
  // operand into two 18 x 9 products that are added in the next stage
  function automatic split_t split_product(logic signed [OP_W-1:0] x, logic signed [OP_W-1:0] y);
    split_t parts;
    logic signed [LOW_W:0] y_low;
    logic signed [HIGH_W-1:0] y_high;
    y_low = {1'b0, y[LOW_W-1:0]};
    y_high = y[OP_W-1:LOW_W];
    parts.high = HIGH_PART_W'(x) * HIGH_PART_W'(y_high);
    parts.low = LOW_PART_W'(x) * LOW_PART_W'(y_low);
    return parts;
  endfunction

  function automatic logic signed [PART_W-1:0] join_product(split_t parts);
    return (PART_W'(parts.high) <<< LOW_W) + PART_W'(parts.low);
  endfunction

  // Track valid and owner through the three stages
  always_ff @(posedge clk) begin
    if (!rst_n || flush) begin
      valid_pipe <= '0;
      lent_pipe  <= '0;
    end else begin
      valid_pipe <= {valid_pipe[1:0], grant ? lend.in_valid : own_valid};
      lent_pipe  <= {lent_pipe[1:0], grant};
    end
  end

  // Select the operands
  always_ff @(posedge clk) begin
    a_re <= grant ? lend.a_re : own_a_re;
    a_im <= grant ? lend.a_im : own_a_im;
    b_re <= grant ? lend.b_re : own_b_re;
    b_im <= grant ? lend.b_im : own_b_im;
  end

  // Form the split products
  always_ff @(posedge clk) begin
    re_re_split <= split_product(a_re, b_re);
    im_im_split <= split_product(a_im, b_im);
    re_im_split <= split_product(a_re, b_im);
    im_re_split <= split_product(a_im, b_re);
  end

  // Add the four halves of each output
  always_ff @(posedge clk) begin
    prod_re <= PROD_W'(join_product(re_re_split)) - PROD_W'(join_product(im_im_split));
    prod_im <= PROD_W'(join_product(re_im_split)) + PROD_W'(join_product(im_re_split));
  end

  assign own_out_valid = valid_pipe[2] && !lent_pipe[2];
  assign lend.grant = grant;
  assign lend.out_valid = valid_pipe[2] && lent_pipe[2];
  assign lend.p_re = prod_re;
  assign lend.p_im = prod_im;

endmodule
