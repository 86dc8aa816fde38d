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
    localparam int unsigned Y_LOW_W     = 9,
    localparam int unsigned FULL_W      = W + 17,
    localparam int unsigned LOW_SUM_W   = X_W + Y_LOW_W + 1,
    localparam int unsigned HIGH_SUM_W  = X_W + Y_W - Y_LOW_W,
    localparam int unsigned FRAC_BITS   = 15,
    localparam int unsigned SOLO_SHIFT  = LOG2N_MAX - 1 - K,
    localparam int unsigned PAIR_SHIFT  = (K + 2 <= LOG2N_MAX) ? LOG2N_MAX - 2 - K : 0
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic        [POS_W-1:0] form_pos,
    input  logic        [  L_W-1:0] form_l,
    input  logic                    in_valid,
    input  logic signed [ WMAX-1:0] in_re,
    input  logic signed [ WMAX-1:0] in_im,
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
  typedef logic signed [X_W+Y_LOW_W-1:0] k1_low_t;
  typedef logic signed [X_W+COEF_W-Y_LOW_W-1:0] k1_high_t;
  typedef logic signed [W+Y_LOW_W-1:0] pair_low_t;
  typedef logic signed [W+Y_W-Y_LOW_W-1:0] pair_high_t;

  localparam full_t ROUND_OFFSET = full_t'(1) <<< (FRAC_BITS - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  /* verilator lint_on UNUSEDSIGNAL */

  // Angle of the sample being formed in the stage
  logic [ANGLE_W-1:0] angle;
  logic [ROM_W-1:0] octant_negated;
  logic [1:0] quadrant;
  logic second_octant;
  logic [ROM_W-1:0] octant_addr;

  // Coefficients and their pre-added forms
  rom_value_t octant_cos;
  rom_value_t octant_sin;
  rom_value_t quarter_cos;
  rom_value_t quarter_sin;
  coef_t table_cos;
  coef_t table_sin;
  coef_t hold_next;
  pair_t smc_next;
  pair_t cps_next;
  coef_t cos_hold;
  pair_t sin_minus_cos;
  pair_t cos_plus_sin;
  logic signed [X_W-1:0] sum_x;
  word_t data_re;
  word_t data_im;

  // Products, joined from their registered parts
  logic part_valid;
  k1_low_t k1_low;
  k1_high_t k1_high;
  pair_low_t k2_low;
  pair_high_t k2_high;
  pair_low_t k3_low;
  pair_high_t k3_high;
  logic signed [LOW_SUM_W-1:0] low_re;
  logic signed [LOW_SUM_W-1:0] low_im;
  logic signed [HIGH_SUM_W-1:0] high_re;
  logic signed [HIGH_SUM_W-1:0] high_im;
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

  assign in_re_link = in_re;
  assign in_im_link = in_im;

  // Compute the angle index from the position and size of the sample formed,
  // and its negative beside it, so that folding onto the octant takes no
  // carry chain after the product
  always_comb begin
    logic [POS_W+1:0] low;
    logic [POS_W+1:0] flipped;
    logic [1:0] factor;
    logic [POS_W+1:0] product;
    logic [POS_W+1:0] product_negated;
    low = (POS_W + 2)'(form_pos & POS_W'((1 << K) - 1));
    flipped = ~low;
    factor = {form_pos[K], form_pos[(K+1)%POS_W]};
    product = (factor[0] ? low : '0) + (factor[1] ? low << 1 : '0);
    product_negated = (factor[0] ? flipped : '0) + (factor[1] ? flipped << 1 : '0) +
        (POS_W + 2)'(factor);
    angle = '0;
    octant_negated = '0;
    if (K + 1 < swr_pkg::MIN_LOG2N) begin
      angle = ANGLE_W'(product << PAIR_SHIFT);
      octant_negated = ROM_W'(product_negated << PAIR_SHIFT);
    end else if (form_l == L_W'(K + 1)) begin
      if (form_pos[K]) begin
        angle = ANGLE_W'(low << SOLO_SHIFT);
        octant_negated = ROM_W'((flipped + 1'b1) << SOLO_SHIFT);
      end
    end else if (form_l > L_W'(K + 1)) begin
      angle = ANGLE_W'(product << PAIR_SHIFT);
      octant_negated = ROM_W'(product_negated << PAIR_SHIFT);
    end
  end

  // Fold the quarter turn onto the first octant. Past the octant the table
  // is read at the mirrored index and its cosine and sine change places.
  assign quadrant = angle[ANGLE_W-1-:2];
  assign second_octant = angle[ROM_W-1];
  assign octant_addr = second_octant ? octant_negated : angle[ROM_W-1:0];

  swr_ifft_rom #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_rom (
      .addr     (octant_addr),
      .cos_value(octant_cos),
      .sin_value(octant_sin)
  );

  // Take the cosine of angle 0 as exactly 32768, so that such a value passes
  // through the rotation unchanged; the table itself stops at 32767
  assign quarter_cos = second_octant ? octant_sin : octant_cos;
  assign quarter_sin = second_octant ? octant_cos : octant_sin;

  always_comb begin
    table_cos = coef_t'(quarter_cos);
    table_sin = coef_t'(quarter_sin);
    if (angle == '0) begin
      table_cos = coef_t'(32768);
    end
  end

  // Map the quadrant onto cosine and sine and pre-add the coefficients of
  // the three-multiplier form, in the step that forms the sample, so that
  // they meet the sample at the multipliers
  function automatic pair_t signed_pair(coef_t value, logic negate);
    return pair_t'(value) ^ {Y_W{negate}};
  endfunction

  always_comb begin
    logic pick_sin;
    logic hold_negate;
    logic smc_negate_cos;
    logic smc_negate_sin;
    logic cps_negate_cos;
    logic cps_negate_sin;
    pick_sin = quadrant[0];
    hold_negate = quadrant[1] ^ quadrant[0];
    smc_negate_cos = quadrant[1] ~^ quadrant[0];
    smc_negate_sin = quadrant[1];
    cps_negate_cos = quadrant[1];
    cps_negate_sin = quadrant[1] ^ quadrant[0];
    hold_next = (coef_t'(pick_sin ? table_sin : table_cos) ^ {COEF_W{hold_negate}}) +
        coef_t'(hold_negate);
    smc_next = signed_pair(table_cos, smc_negate_cos) + signed_pair(table_sin, smc_negate_sin) +
        pair_t'(smc_negate_cos) + pair_t'(smc_negate_sin);
    cps_next = signed_pair(table_cos, cps_negate_cos) + signed_pair(table_sin, cps_negate_sin) +
        pair_t'(cps_negate_cos) + pair_t'(cps_negate_sin);
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      cos_hold <= hold_next;
      sin_minus_cos <= smc_next;
      cos_plus_sin <= cps_next;
    end
  end

  // Pre-add the data straight from the stage's output register
  assign data_re = in_re_link[W-1:0];
  assign data_im = in_im_link[W-1:0];
  assign sum_x = X_W'(data_re) + X_W'(data_im);

  // A full product misses the clock, so each product is formed as
  // registered partial products of about 20 bits, and the parts are joined
  // in the next step. The products are post-added into re' = k1 - k3 and
  // im' = k1 + k2.
  swr_ifft_twiddle_mult #(
      .COEF_W(COEF_W),
      .DATA_W(X_W)
  ) u_k1 (
      .clk (clk),
      .adv (adv),
      .coef(cos_hold),
      .data(sum_x),
      .low (k1_low),
      .high(k1_high)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W(Y_W),
      .DATA_W(W)
  ) u_k2 (
      .clk (clk),
      .adv (adv),
      .coef(sin_minus_cos),
      .data(data_re),
      .low (k2_low),
      .high(k2_high)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W(Y_W),
      .DATA_W(W)
  ) u_k3 (
      .clk (clk),
      .adv (adv),
      .coef(cos_plus_sin),
      .data(data_im),
      .low (k3_low),
      .high(k3_high)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      part_valid <= 1'b0;
    end else if (adv) begin
      part_valid <= in_valid;
    end
  end

  // Add the products with the rounding offset. A tie leaves all fraction
  // bits zero after the offset, and then the quotient is made even. The
  // rotated value stays below 2^(W+15) in magnitude, so the sums are kept
  // modulo 2^(W+17), which keeps the carry chain short.
  assign high_re = HIGH_SUM_W'(k1_high) - HIGH_SUM_W'(k3_high);
  assign high_im = HIGH_SUM_W'(k1_high) + HIGH_SUM_W'(k2_high);
  assign low_re  = LOW_SUM_W'(k1_low) - LOW_SUM_W'(k3_low) + LOW_SUM_W'(ROUND_OFFSET);
  assign low_im  = LOW_SUM_W'(k1_low) + LOW_SUM_W'(k2_low) + LOW_SUM_W'(ROUND_OFFSET);
  assign full_re = (full_t'(high_re) <<< Y_LOW_W) + full_t'(low_re);
  assign full_im = (full_t'(high_im) <<< Y_LOW_W) + full_t'(low_im);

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
