// IFFT twiddle rotator

module swr_ifft_twiddle #(
    parameter  int unsigned LOG2N_MAX   = 11,
    parameter  int unsigned K           = 4,
    parameter  int unsigned W           = 16,
    parameter  int unsigned WMAX        = 20,
    localparam int unsigned POS_W       = LOG2N_MAX,
    localparam int unsigned L_W         = swr_pkg::LOG2N_W,
    localparam int unsigned ANGLE_W     = LOG2N_MAX,
    localparam int unsigned ROM_W       = LOG2N_MAX - 2,
    localparam int unsigned ROM_VALUE_W = 16,
    localparam int unsigned COEF_W      = ROM_VALUE_W + 1,
    localparam int unsigned X_W         = W + 1,
    localparam int unsigned Y_W         = COEF_W + 1,
    localparam int unsigned FULL_W      = W + 17,
    localparam int unsigned FRAC_BITS   = 15,
    localparam int unsigned LOW_W       = 10,
    // Multiply each half of the k1 sum apart at every width, because one part
    // with the shifted add of both halves misses the clock at 16 bits
    localparam int unsigned K1_PARTS    = 4,
    localparam int unsigned PAIR_PARTS  = (W >= 19) ? 4 : 2,
    localparam int unsigned K1_PROD_W   = COEF_W + X_W,
    localparam int unsigned PAIR_PROD_W = Y_W + W,
    localparam int unsigned SOLO_SHIFT  = LOG2N_MAX - 1 - K,
    localparam int unsigned PAIR_SHIFT  = (K + 2 <= LOG2N_MAX) ? LOG2N_MAX - 2 - K : 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic        [POS_W-1:0] next_form_pos,
    input  logic        [  L_W-1:0] next_form_l,
    input  logic                    in_valid,
    input  logic signed [ WMAX-1:0] in_re,
    input  logic signed [ WMAX-1:0] in_im,
    input  logic        [ WMAX+1:0] in_sum,
    output logic                    out_valid,
    output logic signed [ WMAX-1:0] out_re,
    output logic signed [ WMAX-1:0] out_im,
    output logic                    out_sat
);

  typedef logic signed [W-1:0] word_t;
  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [Y_W-1:0] pair_t;
  typedef logic signed [ROM_VALUE_W-1:0] rom_value_t;
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [W+1:0] guard_t;

  localparam full_t ROUND_OFFSET = full_t'(1) <<< (FRAC_BITS - 1);
  localparam coef_t UNIT = coef_t'(32768);

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  logic [WMAX+1:0] in_sum_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // Angle of the sample the stage forms in the next step, then in this one
  logic [ANGLE_W-1:0] angle;
  logic [1:0] quadrant_next;
  logic second_octant_next;
  logic [ROM_W-1:0] octant_addr_next;
  logic zero_angle_next;
  logic [1:0] quadrant;
  logic second_octant;
  logic [ROM_W-1:0] octant_addr;
  logic zero_angle;

  // Signed coefficients of the three-multiplier form
  rom_value_t octant_cos;
  rom_value_t octant_sin;
  rom_value_t minuend;
  rom_value_t subtrahend;
  coef_t coef_k1_next;
  pair_t coef_k2_next;
  pair_t coef_k3_next;
  coef_t coef_k1;
  pair_t coef_k2;
  pair_t coef_k3;
  logic signed [X_W-LOW_W-1:0] sum_high;
  logic [LOW_W:0] sum_low;
  word_t data_re;
  word_t data_im;

  // Products, joined from their registered parts
  logic part_valid;
  logic [K1_PARTS-1:0][K1_PROD_W-1:0] k1_terms;
  logic [PAIR_PARTS-1:0][PAIR_PROD_W-1:0] k2_terms;
  logic [PAIR_PARTS-1:0][PAIR_PROD_W-1:0] k3_terms;
  full_t full_re;
  full_t full_im;
  guard_t quotient_re;
  guard_t quotient_im;
  logic tie_re;
  logic tie_im;
  word_t round_re;
  word_t round_im;
  logic clip_re;
  logic clip_im;

  assign in_re_link  = in_re;
  assign in_im_link  = in_im;
  assign in_sum_link = in_sum;

  // Compute the angle index from the position and size of the sample formed
  // in the next step
  always_comb begin
    logic [POS_W-1:0] low;
    logic [1:0] factor;
    logic [POS_W+1:0] product;
    low = next_form_pos & POS_W'((1 << K) - 1);
    factor = {next_form_pos[K], next_form_pos[(K+1)%POS_W]};
    product = (POS_W + 2)'(low) * (POS_W + 2)'(factor);
    angle = '0;
    if (K + 1 < swr_pkg::MIN_LOG2N) begin
      angle = ANGLE_W'(product << PAIR_SHIFT);
    end else if (next_form_l == L_W'(K + 1)) begin
      if (next_form_pos[K]) begin
        angle = ANGLE_W'(low << SOLO_SHIFT);
      end
    end else if (next_form_l > L_W'(K + 1)) begin
      angle = ANGLE_W'(product << PAIR_SHIFT);
    end
  end

  // Fold the quarter turn onto the first octant. Past the octant the table
  // is read at the mirrored index and its cosine and sine change places.
  assign quadrant_next = angle[ANGLE_W-1-:2];
  assign second_octant_next = angle[ROM_W-1];
  assign octant_addr_next = second_octant_next ? ROM_W'(-angle[ROM_W-1:0]) : angle[ROM_W-1:0];
  assign zero_angle_next = (angle == '0);

  // Register the fold every cycle, as the stage registers its position, so
  // that the table read starts at flops in the step that forms the sample
  always_ff @(posedge clk) begin
    quadrant <= quadrant_next;
    second_octant <= second_octant_next;
    octant_addr <= octant_addr_next;
    zero_angle <= zero_angle_next;
  end

  swr_ifft_rom #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_rom (
      .addr     (octant_addr),
      .cos_value(octant_cos),
      .sin_value(octant_sin)
  );

  // With c and s the quarter-turn cosine and sine, the products are
  // k1 = (re + im) c, k2 = re (s - c) and k3 = -im (c + s) up to the
  // quadrant, which takes c from c or s and the other two from c + s and
  // c - s, and sets the signs. Every coefficient carries its own sign, so
  // the products need no negation. A negation is folded into the add as
  // inverted operands and their ones, which keeps one carry chain behind the
  // table.
  assign minuend = second_octant ? octant_sin : octant_cos;
  assign subtrahend = second_octant ? octant_cos : octant_sin;

  function automatic pair_t signed_pair(rom_value_t cos_value, rom_value_t sin_value,
                                        rom_value_t larger, rom_value_t smaller, logic difference,
                                        logic negate);
    rom_value_t first;
    rom_value_t second;
    logic invert_first;
    logic invert_second;
    first = difference ? larger : cos_value;
    second = difference ? smaller : sin_value;
    invert_first = negate;
    invert_second = negate ^ difference;
    return (pair_t'(first) ^ {Y_W{invert_first}}) +
        (pair_t'(second) ^ {Y_W{invert_second}}) + pair_t'(invert_first) + pair_t'(invert_second);
  endfunction

  // Take the cosine of angle 0 as exactly 32768, so that such a value passes
  // through the rotation unchanged; the table itself stops at 32767
  always_comb begin
    logic negate_k2;
    logic negate_k3;
    negate_k2 = quadrant[1] ~^ quadrant[0];
    negate_k3 = !quadrant[1];
    if (zero_angle) begin
      coef_k1_next = UNIT;
      coef_k2_next = negate_k2 ? -pair_t'(UNIT) : pair_t'(UNIT);
      coef_k3_next = negate_k3 ? -pair_t'(UNIT) : pair_t'(UNIT);
    end else begin
      coef_k1_next = (quadrant[0] ^ second_octant) ? coef_t'(octant_sin) : coef_t'(octant_cos);
      if (quadrant[1] ^ quadrant[0]) begin
        coef_k1_next = -coef_k1_next;
      end
      coef_k2_next =
          signed_pair(octant_cos, octant_sin, minuend, subtrahend, !quadrant[0], negate_k2);
      coef_k3_next =
          signed_pair(octant_cos, octant_sin, minuend, subtrahend, quadrant[0], negate_k3);
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      coef_k1 <= coef_k1_next;
      coef_k2 <= coef_k2_next;
      coef_k3 <= coef_k3_next;
    end
  end

  // Take the data and their sum from the stage's output registers. The sum
  // comes as two halves added apart, the low one with its carry.
  assign data_re  = in_re_link[W-1:0];
  assign data_im  = in_im_link[W-1:0];
  assign sum_low  = in_sum_link[LOW_W:0];
  assign sum_high = in_sum_link[LOW_W+1+:X_W-LOW_W];

  // A full product misses the clock, so each product is formed as
  // registered partial products of about 20 bits, and the parts are joined
  // in the next step
  swr_ifft_twiddle_mult #(
      .COEF_W    (COEF_W),
      .HIGH_W    (X_W - LOW_W),
      .LOW_W     (LOW_W + 1),
      .DATA_PARTS(K1_PARTS / 2)
  ) u_k1 (
      .clk      (clk),
      .adv      (adv),
      .coef     (coef_k1),
      .data_high(sum_high),
      .data_low (sum_low),
      .terms    (k1_terms)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W    (Y_W),
      .HIGH_W    (W - LOW_W),
      .LOW_W     (LOW_W),
      .DATA_PARTS(PAIR_PARTS / 2)
  ) u_k2 (
      .clk      (clk),
      .adv      (adv),
      .coef     (coef_k2),
      .data_high(data_re[W-1:LOW_W]),
      .data_low (data_re[LOW_W-1:0]),
      .terms    (k2_terms)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W    (Y_W),
      .HIGH_W    (W - LOW_W),
      .LOW_W     (LOW_W),
      .DATA_PARTS(PAIR_PARTS / 2)
  ) u_k3 (
      .clk      (clk),
      .adv      (adv),
      .coef     (coef_k3),
      .data_high(data_im[W-1:LOW_W]),
      .data_low (data_im[LOW_W-1:0]),
      .terms    (k3_terms)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      part_valid <= 1'b0;
    end else if (adv) begin
      part_valid <= in_valid;
    end
  end

  // Join all partial products of re' = k1 + k3 and im' = k1 + k2 with the
  // rounding offset in one sum each, so that one carry chain follows the
  // adder tree. The rotated value stays below 2^(W+15) in magnitude, so the
  // sums are kept modulo 2^(W+17). A tie leaves all fraction bits zero after
  // the offset, and then the quotient is made even.
  always_comb begin
    full_re = ROUND_OFFSET;
    full_im = ROUND_OFFSET;
    for (int part = 0; part < K1_PARTS; part++) begin
      full_re = full_re + full_t'($signed(k1_terms[part]));
      full_im = full_im + full_t'($signed(k1_terms[part]));
    end
    for (int part = 0; part < PAIR_PARTS; part++) begin
      full_re = full_re + full_t'($signed(k3_terms[part]));
      full_im = full_im + full_t'($signed(k2_terms[part]));
    end
  end

  // Register the quotient with two guard bits and the tie flag. Making a tie
  // even and clipping follow the register, because the join's carry chain
  // leaves no time for them; a tie never moves a quotient across the limits.
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      quotient_re <= full_re[FULL_W-1:FRAC_BITS];
      quotient_im <= full_im[FULL_W-1:FRAC_BITS];
      tie_re <= (full_re[FRAC_BITS-1:0] == '0);
      tie_im <= (full_im[FRAC_BITS-1:0] == '0);
    end
  end

  function automatic word_t round_clip(guard_t quotient, logic tie, output logic clipped);
    word_t value;
    value = word_t'(quotient);
    value[0] = value[0] && !tie;
    clipped = (quotient[W+1:W-1] != '0) && (quotient[W+1:W-1] != '1);
    if (clipped) begin
      value = quotient[W+1] ? word_t'({1'b1, {(W - 1) {1'b0}}}) : word_t'({1'b0, {(W - 1) {1'b1}}});
    end
    return value;
  endfunction

  always_comb begin
    round_re = round_clip(quotient_re, tie_re, clip_re);
    round_im = round_clip(quotient_im, tie_im, clip_im);
  end

  assign out_re  = WMAX'(round_re);
  assign out_im  = WMAX'(round_im);
  assign out_sat = out_valid && (clip_re || clip_im);

endmodule
