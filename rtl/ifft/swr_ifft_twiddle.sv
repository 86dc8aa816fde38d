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
  word_t data_re[3];
  word_t data_im[3];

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

  // Coefficient stage
  coef_t table_sin;
  coef_t coef_cos;
  coef_t coef_sin;

  // Pre-add stage
  logic signed [W:0] sum_x;
  logic signed [COEF_W:0] sin_minus_cos;
  logic signed [COEF_W:0] cos_plus_sin;
  coef_t cos_hold;
  word_t re_hold;
  word_t im_hold;

  // Product and post-add stages
  product_t product_1;
  product_t product_2;
  product_t product_3;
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
      for (int step = 1; step < 3; step++) begin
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

  // Map the quadrant onto cosine and sine
  assign table_sin = table_sin_zero ? coef_t'(0) : table_sin_raw;

  always_ff @(posedge clk) begin
    if (adv) begin
      unique case (table_quadrant)
        2'd0: begin
          coef_cos <= table_cos;
          coef_sin <= table_sin;
        end
        2'd1: begin
          coef_cos <= -table_sin;
          coef_sin <= table_cos;
        end
        2'd2: begin
          coef_cos <= -table_cos;
          coef_sin <= -table_sin;
        end
        default: begin
          coef_cos <= table_sin;
          coef_sin <= -table_cos;
        end
      endcase
    end
  end

  // Pre-add the operands of the three-multiplier form
  always_ff @(posedge clk) begin
    if (adv) begin
      sum_x <= (W + 1)'(data_re[2]) + (W + 1)'(data_im[2]);
      sin_minus_cos <= (COEF_W + 1)'(coef_sin) - (COEF_W + 1)'(coef_cos);
      cos_plus_sin <= (COEF_W + 1)'(coef_cos) + (COEF_W + 1)'(coef_sin);
      cos_hold <= coef_cos;
      re_hold <= data_re[2];
      im_hold <= data_im[2];
    end
  end

  // Multiply
  always_ff @(posedge clk) begin
    if (adv) begin
      product_1 <= product_t'(cos_hold) * product_t'(sum_x);
      product_2 <= product_t'(re_hold) * product_t'(sin_minus_cos);
      product_3 <= product_t'(im_hold) * product_t'(cos_plus_sin);
    end
  end

  // Post-add
  always_ff @(posedge clk) begin
    if (adv) begin
      full_re <= product_1 - product_3;
      full_im <= product_1 + product_2;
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
