// Complex multiplier shared with the fit

module swr_ingest_cmul #(
    localparam int unsigned OP_W   = 18,
    localparam int unsigned PROD_W = 2 * OP_W + 1
) (
    input logic clk,
    input logic rst_n,
    input logic flush,
    input logic grant,

    input logic                   own_valid,
    input logic signed [OP_W-1:0] own_a_re,
    input logic signed [OP_W-1:0] own_a_im,
    input logic signed [OP_W-1:0] own_b_re,
    input logic signed [OP_W-1:0] own_b_im,

    output logic                     own_out_valid,
    output logic signed [PROD_W-1:0] prod_re,
    output logic signed [PROD_W-1:0] prod_im,

    swr_cmul_if.owner lend
);

  localparam int unsigned LOW_W = OP_W / 2;
  localparam int unsigned HIGH_W = OP_W - LOW_W;
  localparam int unsigned LOW_PART_W = OP_W + LOW_W + 1;
  localparam int unsigned HIGH_PART_W = OP_W + HIGH_W;
  localparam int unsigned UPPER_W = LOW_PART_W - LOW_W;
  localparam int unsigned LOWER_W = LOW_W + 2;

  // One product split on the second operand: x y_high, and x y_low cut into
  // the bits above and below the split
  typedef struct packed {
    logic signed [HIGH_PART_W-1:0] high;
    logic signed [UPPER_W-1:0]     upper;
  } split_t;

  logic [2:0] valid_pipe;
  logic [2:0] lent_pipe;

  logic signed [OP_W-1:0] a_re;
  logic signed [OP_W-1:0] a_im;
  logic signed [OP_W-1:0] b_re;
  logic signed [OP_W-1:0] b_im;
  split_t re_re_split;
  split_t im_im_split;
  split_t re_im_split;
  split_t im_re_split;
  logic signed [LOWER_W-1:0] lower_re;
  logic signed [LOWER_W-1:0] lower_im;

  // An 18 x 18 product does not fit one cycle, so each is split on the second
  // operand into two 18 x 9 products that are added in the next stage
  function automatic logic signed [HIGH_PART_W-1:0] high_product(logic signed [OP_W-1:0] x,
                                                                 logic [HIGH_W-1:0] y_high);
    return HIGH_PART_W'(x) * HIGH_PART_W'($signed(y_high));
  endfunction

  function automatic logic signed [LOW_PART_W-1:0] low_product(logic signed [OP_W-1:0] x,
                                                               logic [LOW_W-1:0] y_low);
    return LOW_PART_W'(x) * LOW_PART_W'({1'b0, y_low});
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

  // Form the split products, and add their lowest bits here, where the
  // multipliers give them early, so the next stage's carry chain starts at
  // the split
  logic signed [LOW_PART_W-1:0] re_re_low;
  logic signed [LOW_PART_W-1:0] im_im_low;
  logic signed [LOW_PART_W-1:0] re_im_low;
  logic signed [LOW_PART_W-1:0] im_re_low;
  assign re_re_low = low_product(a_re, b_re[LOW_W-1:0]);
  assign im_im_low = low_product(a_im, b_im[LOW_W-1:0]);
  assign re_im_low = low_product(a_re, b_im[LOW_W-1:0]);
  assign im_re_low = low_product(a_im, b_re[LOW_W-1:0]);

  always_ff @(posedge clk) begin
    re_re_split <= '{
        high: high_product(a_re, b_re[OP_W-1:LOW_W]),
        upper: re_re_low[LOW_PART_W-1:LOW_W]
    };
    im_im_split <= '{
        high: high_product(a_im, b_im[OP_W-1:LOW_W]),
        upper: im_im_low[LOW_PART_W-1:LOW_W]
    };
    re_im_split <= '{
        high: high_product(a_re, b_im[OP_W-1:LOW_W]),
        upper: re_im_low[LOW_PART_W-1:LOW_W]
    };
    im_re_split <= '{
        high: high_product(a_im, b_re[OP_W-1:LOW_W]),
        upper: im_re_low[LOW_PART_W-1:LOW_W]
    };
    lower_re <= LOWER_W'(re_re_low[LOW_W-1:0]) - LOWER_W'(im_im_low[LOW_W-1:0]);
    lower_im <= LOWER_W'(re_im_low[LOW_W-1:0]) + LOWER_W'(im_re_low[LOW_W-1:0]);
  end

  // Add the parts above the split, then the low sum
  function automatic logic signed [PROD_W-1:0] upper_sum(split_t parts);
    return PROD_W'(parts.high) + PROD_W'(parts.upper);
  endfunction

  always_ff @(posedge clk) begin
    prod_re <= ((upper_sum(re_re_split) - upper_sum(im_im_split)) <<< LOW_W) + PROD_W'(lower_re);
    prod_im <= ((upper_sum(re_im_split) + upper_sum(im_re_split)) <<< LOW_W) + PROD_W'(lower_im);
  end

  assign own_out_valid = valid_pipe[2] && !lent_pipe[2];
  assign lend.grant = grant;
  assign lend.out_valid = valid_pipe[2] && lent_pipe[2];
  assign lend.p_re = prod_re;
  assign lend.p_im = prod_im;

endmodule
