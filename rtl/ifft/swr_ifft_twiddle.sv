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
    input  logic        [POS_W-1:0] next_form_pos,
    input  logic        [  L_W-1:0] next_form_l,
    input  logic                    in_valid,
    input  logic signed [ WMAX-1:0] in_re,
    input  logic signed [ WMAX-1:0] in_im,
    input  logic signed [   WMAX:0] in_sum,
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
  typedef logic signed [LOW_SUM_W-1:0] low_sum_t;
  typedef logic signed [HIGH_SUM_W-1:0] high_sum_t;

  // Signs of the products on one data part, which the multipliers apply
  typedef struct packed {
    logic k2;
    logic k3;
  } signs_t;

  localparam full_t ROUND_OFFSET = full_t'(1) <<< (FRAC_BITS - 1);
  localparam coef_t UNIT = coef_t'(32768);

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  logic signed [WMAX:0] in_sum_link;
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

  // Coefficients of the three-multiplier form, as magnitudes and signs
  rom_value_t octant_cos;
  rom_value_t octant_sin;
  rom_value_t minuend;
  rom_value_t subtrahend;
  pair_t cos_plus_sin;
  pair_t cos_minus_sin;
  coef_t coef_k1_next;
  pair_t coef_k2_next;
  pair_t coef_k3_next;
  signs_t signs_next;
  coef_t coef_k1;
  pair_t coef_k2;
  pair_t coef_k3;
  signs_t coef_signs;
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
  low_sum_t low_re;
  low_sum_t low_im;
  high_sum_t high_re;
  high_sum_t high_im;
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
  // k1 = (re + im) c, k2 = re (s - c) and k3 = im (c + s) up to their signs,
  // where the quadrant takes c from c or s and the other two from c + s
  // and c - s. The sign of k1 goes with its coefficient, and the k2 and k3
  // multipliers apply theirs to the partial products, so that only a
  // negation of the table value follows the table.
  assign minuend = second_octant ? octant_sin : octant_cos;
  assign subtrahend = second_octant ? octant_cos : octant_sin;
  assign cos_plus_sin = pair_t'(octant_cos) + pair_t'(octant_sin);
  assign cos_minus_sin = pair_t'(minuend) - pair_t'(subtrahend);

  // Take the cosine of angle 0 as exactly 32768, so that such a value passes
  // through the rotation unchanged; the table itself stops at 32767
  always_comb begin
    if (zero_angle) begin
      coef_k1_next = UNIT;
      coef_k2_next = pair_t'(UNIT);
      coef_k3_next = pair_t'(UNIT);
    end else begin
      coef_k1_next = (quadrant[0] ^ second_octant) ? coef_t'(octant_sin) : coef_t'(octant_cos);
      if (quadrant[1] ^ quadrant[0]) begin
        coef_k1_next = -coef_k1_next;
      end
      coef_k2_next = quadrant[0] ? cos_plus_sin : cos_minus_sin;
      coef_k3_next = quadrant[0] ? cos_minus_sin : cos_plus_sin;
    end
    signs_next.k2 = quadrant[1] ~^ quadrant[0];
    signs_next.k3 = quadrant[1];
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      coef_k1 <= coef_k1_next;
      coef_k2 <= coef_k2_next;
      coef_k3 <= coef_k3_next;
      coef_signs <= signs_next;
    end
  end

  // Take the data and their sum from the stage's output registers
  assign data_re = in_re_link[W-1:0];
  assign data_im = in_im_link[W-1:0];
  assign sum_x   = in_sum_link[X_W-1:0];

  // A full product misses the clock, so each product is formed as
  // registered partial products of about 20 bits, and the parts are joined
  // in the next step
  swr_ifft_twiddle_mult #(
      .COEF_W(COEF_W),
      .DATA_W(X_W)
  ) u_k1 (
      .clk   (clk),
      .adv   (adv),
      .coef  (coef_k1),
      .data  (sum_x),
      .negate(1'b0),
      .low   (k1_low),
      .high  (k1_high)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W(Y_W),
      .DATA_W(W)
  ) u_k2 (
      .clk   (clk),
      .adv   (adv),
      .coef  (coef_k2),
      .data  (data_re),
      .negate(coef_signs.k2),
      .low   (k2_low),
      .high  (k2_high)
  );

  swr_ifft_twiddle_mult #(
      .COEF_W(Y_W),
      .DATA_W(W)
  ) u_k3 (
      .clk   (clk),
      .adv   (adv),
      .coef  (coef_k3),
      .data  (data_im),
      .negate(!coef_signs.k3),
      .low   (k3_low),
      .high  (k3_high)
  );

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      part_valid <= 1'b0;
    end else if (adv) begin
      part_valid <= in_valid;
    end
  end

  // Join the products into re' = k1 - k3 and im' = k1 + k2 with the rounding
  // offset; the k3 multiplier gives -k3. The rotated value stays below
  // 2^(W+15) in magnitude, so the sums are kept modulo 2^(W+17), which keeps
  // the carry chain short. A tie leaves all fraction bits zero after the
  // offset, and then the quotient is made even.
  assign high_re = HIGH_SUM_W'(k1_high) + HIGH_SUM_W'(k3_high);
  assign high_im = HIGH_SUM_W'(k1_high) + HIGH_SUM_W'(k2_high);
  assign low_re  = LOW_SUM_W'(k1_low) + LOW_SUM_W'(k3_low) + LOW_SUM_W'(ROUND_OFFSET);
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
