// IFFT twiddle rotator

module swr_ifft_twiddle #(
    parameter  int unsigned LOG2N_MAX   = 11,
    parameter  int unsigned K           = 2,
    parameter  int unsigned W           = 16,
    parameter  int unsigned WMAX        = 20,
    parameter  int unsigned SEQ_W       = 3,
    localparam int unsigned POS_W       = LOG2N_MAX,
    localparam int unsigned L_W         = swr_pkg::LOG2N_W,
    localparam int unsigned ANGLE_W     = LOG2N_MAX,
    localparam int unsigned ROM_W       = LOG2N_MAX - 2,
    localparam int unsigned ROM_VALUE_W = 16,
    localparam int unsigned COEF_W      = ROM_VALUE_W + 1,
    localparam int unsigned PRODUCT_W   = W + COEF_W + 2,
    localparam int unsigned FRAC_BITS   = 15,
    localparam int unsigned X_W         = W + 1,
    localparam int unsigned Y_W         = COEF_W + 1,
    localparam int unsigned X_LOW_W     = 10,
    localparam int unsigned Y_LOW_W     = 9,
    localparam int unsigned MID_W       = W + 5,
    localparam int unsigned LOW_SHIFT   = X_LOW_W + Y_LOW_W,
    localparam int unsigned DEPTH       = 6,
    localparam int unsigned SOLO_SHIFT  = LOG2N_MAX - 1 - K,
    localparam int unsigned PAIR_SHIFT  = (K + 2 <= LOG2N_MAX) ? LOG2N_MAX - 2 - K : 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic                    in_valid,
    input  logic signed [ WMAX-1:0] in_re,
    input  logic signed [ WMAX-1:0] in_im,
    input  logic        [POS_W-1:0] in_pos,
    input  logic        [  L_W-1:0] in_l,
    input  logic        [SEQ_W-1:0] in_seq,
    output logic                    out_valid,
    output logic signed [ WMAX-1:0] out_re,
    output logic signed [ WMAX-1:0] out_im,
    output logic        [POS_W-1:0] out_pos,
    output logic        [  L_W-1:0] out_l,
    output logic        [SEQ_W-1:0] out_seq,
    output logic                    ovf_event,
    output logic        [SEQ_W-1:0] ovf_seq
);

  typedef logic signed [W-1:0] word_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [ROM_VALUE_W-1:0] rom_value_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;

  // Partial products of the high and low parts of both operands
  typedef logic signed [X_W-X_LOW_W+Y_W-Y_LOW_W-1:0] outer_high_t;
  typedef logic [X_LOW_W+Y_LOW_W-1:0] outer_low_t;
  typedef logic signed [MID_W-1:0] mid_t;
  typedef logic signed [X_W-X_LOW_W+Y_W-Y_LOW_W:0] high_sum_t;
  typedef logic [X_LOW_W+Y_LOW_W:0] low_sum_t;

  localparam low_sum_t LOW_BIAS = low_sum_t'(1) << LOW_SHIFT;

  typedef struct packed {
    outer_high_t high;
    outer_low_t  low;
    mid_t        upper_lower;
    mid_t        lower_upper;
  } split_t;

  // Sample and side information, carried down the pipeline
  typedef struct packed {
    logic [POS_W-1:0] pos;
    logic [L_W-1:0]   l;
    logic [SEQ_W-1:0] seq;
  } carry_t;

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  /* verilator lint_on UNUSEDSIGNAL */

  logic [ANGLE_W-1:0] angle;
  carry_t carry_in;
  carry_t carry[DEPTH];
  logic carry_valid[DEPTH];
  word_t data_re[2];
  word_t data_im[2];

  // Angle stage
  logic [1:0] angle_quadrant;
  logic [ROM_W-1:0] angle_index;
  logic [ROM_W-1:0] angle_mirror;

  // Table stage
  coef_t table_cos;
  coef_t table_sin_raw;
  logic [1:0] table_quadrant;
  logic table_sin_zero;
  rom_value_t rom_direct;
  rom_value_t rom_mirror;

  // Coefficient and pre-add stage
  typedef logic signed [COEF_W:0] pair_t;
  coef_t table_sin;
  pair_t pair_sum;
  pair_t pair_difference;
  pair_t pair_reverse;
  pair_t pair_negative;
  logic signed [W:0] sum_x;
  logic signed [COEF_W:0] sin_minus_cos;
  logic signed [COEF_W:0] cos_plus_sin;
  coef_t cos_hold;
  word_t re_hold;
  word_t im_hold;

  // Product and post-add stages
  split_t product_1;
  split_t product_2;
  split_t product_3;
  outer_high_t high_3_inverted;
  mid_t cross_1;
  mid_t cross_2;
  mid_t cross_3;
  high_sum_t high_re;
  high_sum_t high_im;
  low_sum_t low_re;
  low_sum_t low_im;
  mid_t cross_re;
  mid_t cross_im;
  product_t full_re;
  product_t full_im;

  word_t round_re;
  word_t round_im;
  logic round_sat;

  assign in_re_link = in_re;
  assign in_im_link = in_im;

  // Compute the angle index from the position and size
  always_comb begin
    logic [POS_W-1:0] low;
    logic [1:0] factor;
    logic [POS_W+1:0] product;
    low = in_pos & POS_W'((1 << K) - 1);
    factor = {in_pos[K], in_pos[(K+1)%POS_W]};
    product = (POS_W + 2)'(low) * (POS_W + 2)'(factor);
    angle = '0;
    if (in_l == L_W'(K + 1)) begin
      if (in_pos[K]) begin
        angle = ANGLE_W'(low << SOLO_SHIFT);
      end
    end else if (in_l > L_W'(K + 1)) begin
      angle = ANGLE_W'(product << PAIR_SHIFT);
    end
  end

  assign carry_in = '{pos: in_pos, l: in_l, seq: in_seq};

  // Advance the carried sample
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      for (int step = 0; step < DEPTH; step++) begin
        carry_valid[step] <= 1'b0;
      end
    end else if (adv) begin
      carry_valid[0] <= in_valid;
      for (int step = 1; step < DEPTH; step++) begin
        carry_valid[step] <= carry_valid[step-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      carry[0] <= carry_in;
      for (int step = 1; step < DEPTH; step++) begin
        carry[step] <= carry[step-1];
      end
      data_re[0] <= in_re_link[W-1:0];
      data_im[0] <= in_im_link[W-1:0];
      for (int step = 1; step < 2; step++) begin
        data_re[step] <= data_re[step-1];
        data_im[step] <= data_im[step-1];
      end
    end
  end

  // Split the angle into quadrant and table index
  always_ff @(posedge clk) begin
    if (adv) begin
      angle_quadrant <= angle[ANGLE_W-1-:2];
      angle_index <= angle[ROM_W-1:0];
      angle_mirror <= ROM_W'(0) - angle[ROM_W-1:0];
    end
  end

  // Read the quarter-wave table at the index and its mirror
  swr_ifft_rom #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_rom_direct (
      .addr (angle_index),
      .value(rom_direct)
  );

  swr_ifft_rom #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_rom_mirror (
      .addr (angle_mirror),
      .value(rom_mirror)
  );

  // Take the cosine of angle 0 as exactly 32768, so that such a value passes
  // through the rotation unchanged; the table itself stops at 32767
  always_ff @(posedge clk) begin
    if (adv) begin
      table_cos <= (angle_index == '0 && angle_quadrant == 2'd0) ? coef_t'(32768) : coef_t'(rom_direct);
      table_sin_raw <= coef_t'(rom_mirror);
      table_sin_zero <= (angle_index == '0);
      table_quadrant <= angle_quadrant;
    end
  end

  // Map the quadrant onto cosine and sine and pre-add the operands of the
  // three-multiplier form in one step. Each quadrant's sums are formed
  // directly from the table values, so no negation sits before an adder.
  assign table_sin = table_sin_zero ? coef_t'(0) : table_sin_raw;

  assign pair_sum = pair_t'(table_cos) + pair_t'(table_sin);
  assign pair_difference = pair_t'(table_sin) - pair_t'(table_cos);
  assign pair_reverse = pair_t'(table_cos) - pair_t'(table_sin);
  assign pair_negative = -pair_t'(table_cos) - pair_t'(table_sin);

  always_ff @(posedge clk) begin
    if (adv) begin
      unique case (table_quadrant)
        2'd0: begin
          cos_hold <= table_cos;
          sin_minus_cos <= pair_difference;
          cos_plus_sin <= pair_sum;
        end
        2'd1: begin
          cos_hold <= -table_sin;
          sin_minus_cos <= pair_sum;
          cos_plus_sin <= pair_reverse;
        end
        2'd2: begin
          cos_hold <= -table_cos;
          sin_minus_cos <= pair_reverse;
          cos_plus_sin <= pair_negative;
        end
        default: begin
          cos_hold <= table_sin;
          sin_minus_cos <= pair_negative;
          cos_plus_sin <= pair_difference;
        end
      endcase
      sum_x   <= (W + 1)'(data_re[1]) + (W + 1)'(data_im[1]);
      re_hold <= data_re[1];
      im_hold <= data_im[1];
    end
  end

  // A full product misses the clock, so both operands are split and the four
  // partial products are registered
  function automatic split_t split_product(logic signed [X_W-1:0] x, logic signed [Y_W-1:0] y);
    split_t parts;
    logic signed [X_W-X_LOW_W-1:0] x_high;
    logic [X_LOW_W-1:0] x_low;
    logic signed [Y_W-Y_LOW_W-1:0] y_high;
    logic [Y_LOW_W-1:0] y_low;
    x_high = x[X_W-1:X_LOW_W];
    x_low = x[X_LOW_W-1:0];
    y_high = y[Y_W-1:Y_LOW_W];
    y_low = y[Y_LOW_W-1:0];
    parts.high = outer_high_t'(x_high) * outer_high_t'(y_high);
    parts.low = outer_low_t'(x_low) * outer_low_t'(y_low);
    parts.upper_lower = mid_t'(x_high) * mid_t'(signed'({1'b0, y_low}));
    parts.lower_upper = mid_t'(signed'({1'b0, x_low})) * mid_t'(y_high);
    return parts;
  endfunction

  // Multiply the parts
  always_ff @(posedge clk) begin
    if (adv) begin
      product_1 <= split_product(sum_x, Y_W'(cos_hold));
      product_2 <= split_product(X_W'(re_hold), sin_minus_cos);
      product_3 <= split_product(X_W'(im_hold), cos_plus_sin);
    end
  end

  // Sum the cross parts of each product
  assign cross_1 = (product_1.upper_lower <<< (X_LOW_W - Y_LOW_W)) + product_1.lower_upper;
  assign cross_2 = (product_2.upper_lower <<< (X_LOW_W - Y_LOW_W)) + product_2.lower_upper;
  assign cross_3 = (product_3.upper_lower <<< (X_LOW_W - Y_LOW_W)) + product_3.lower_upper;

  // Post-add the high, low and cross parts apart. The low difference is
  // offset by 2^19 to keep it positive and the high one is one less to take
  // the offset back, so that the join sees no sign extension of it.
  assign high_3_inverted = ~product_3.high;

  always_ff @(posedge clk) begin
    if (adv) begin
      high_re  <= high_sum_t'(product_1.high) + high_sum_t'(high_3_inverted);
      high_im  <= high_sum_t'(product_1.high) + high_sum_t'(product_2.high);
      low_re   <= (low_sum_t'(product_1.low) - low_sum_t'(product_3.low)) ^ LOW_BIAS;
      low_im   <= low_sum_t'(product_1.low) + low_sum_t'(product_2.low);
      cross_re <= cross_1 - cross_3;
      cross_im <= cross_1 + cross_2;
    end
  end

  // Join the parts
  always_ff @(posedge clk) begin
    if (adv) begin
      full_re <= (product_t'(high_re) <<< LOW_SHIFT) + product_t'(low_re)
          + (product_t'(cross_re) <<< Y_LOW_W);
      full_im <= (product_t'(high_im) <<< LOW_SHIFT) + product_t'(low_im)
          + (product_t'(cross_im) <<< Y_LOW_W);
    end
  end

  // Round half to even by 15 bits and saturate
  function automatic word_t round_clip(product_t value, output logic clipped);
    product_t quotient;
    logic [FRAC_BITS-1:0] rest;
    logic up;
    product_t top;
    product_t bottom;
    quotient = value >>> FRAC_BITS;
    rest = value[FRAC_BITS-1:0];
    up = rest[FRAC_BITS-1] && ((rest[FRAC_BITS-2:0] != '0) || quotient[0]);
    quotient = quotient + product_t'(up);
    top = product_t'({1'b0, {(W - 1) {1'b1}}});
    bottom = -top - product_t'(1);
    clipped = (quotient > top) || (quotient < bottom);
    if (quotient > top) begin
      return word_t'(top);
    end else if (quotient < bottom) begin
      return word_t'(bottom);
    end
    return word_t'(quotient);
  endfunction

  always_comb begin
    logic clip_re;
    logic clip_im;
    round_re  = round_clip(full_re, clip_re);
    round_im  = round_clip(full_im, clip_im);
    round_sat = carry_valid[DEPTH-1] && (clip_re || clip_im);
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= carry_valid[DEPTH-1];
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      out_re  <= WMAX'(round_re);
      out_im  <= WMAX'(round_im);
      out_pos <= carry[DEPTH-1].pos;
      out_l   <= carry[DEPTH-1].l;
      out_seq <= carry[DEPTH-1].seq;
    end
  end

  assign ovf_event = adv && round_sat;
  assign ovf_seq   = carry[DEPTH-1].seq;

endmodule
