// IFFT sixteenth-turn rotator

module swr_ifft_twiddle_const #(
    parameter  int unsigned LOG2N_MAX = 11,
    parameter  int unsigned K         = 2,
    parameter  int unsigned W         = 19,
    parameter  int unsigned WMAX      = 20,
    localparam int unsigned POS_W     = LOG2N_MAX,
    localparam int unsigned L_W       = swr_pkg::LOG2N_W,
    localparam int unsigned TURN_W    = 4,
    localparam int unsigned FULL_W    = W + 17,
    localparam int unsigned FRAC_BITS = 15,
    localparam int unsigned HIGH_W    = FULL_W - FRAC_BITS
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
    output logic                    out_valid,
    output logic signed [ WMAX-1:0] out_re,
    output logic signed [ WMAX-1:0] out_im,
    output logic                    out_sat
);

  typedef logic signed [W-1:0] word_t;
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [HIGH_W-1:0] guard_t;

  // Rows in use: the first operand at 32767 (less), T[Q/4] (sixteenth) or
  // T[Q/2] (eighth) instead of 32768, and the second at T[Q/2] or T[3Q/4]
  typedef struct packed {
    logic less;
    logic sixteenth;
    logic eighth;
    logic turning;
    logic second_eighth;
    logic second_sixteenth;
  } scale_t;

  // Operands of one output part: scale x first + second x (T[Q/2] or T[3Q/4]).
  // Each part keeps its own copy of the scale, because one copy drives the
  // row selects of both parts through a deep buffer tree.
  typedef struct packed {
    scale_t scale;
    logic   first_im;
    logic   first_negate;
    logic   second_im;
    logic   second_negate;
  } operands_t;

  // One output part in carry-save form above the fraction, with the fraction
  // already resolved to its carry and tie flag
  typedef struct packed {
    guard_t sum;
    guard_t carry;
    logic   fraction_carry;
    logic   tie;
  } saved_t;

  localparam int unsigned ROWS = 12;
  localparam full_t ROUND_OFFSET = full_t'(1) <<< (FRAC_BITS - 1);

  // Sums of the positive and the negative digits of each scale
  localparam int unsigned UNIT_PLUS = 32768;
  localparam int unsigned LESS_PLUS = 32768;
  localparam int unsigned LESS_MINUS = 1;
  localparam int unsigned SIXTEENTH_PLUS = 32834;
  localparam int unsigned SIXTEENTH_MINUS = 2560;
  localparam int unsigned EIGHTH_PLUS = 33410;
  localparam int unsigned EIGHTH_MINUS = 10240;
  localparam int unsigned SECOND_SIXTEENTH_PLUS = 16640;
  localparam int unsigned SECOND_SIXTEENTH_MINUS = 4100;

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  logic [L_W-1:0] unused_form_l;
  logic [POS_W-1:0] unused_form_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  // Turn of the sample the stage forms, and the operands it selects
  logic [TURN_W-1:0] turn;
  operands_t operands_re_next;
  operands_t operands_im_next;
  operands_t operands_re;
  operands_t operands_im;

  // Saved sums, then the quotient
  word_t data_re;
  word_t data_im;
  saved_t saved_re_next;
  saved_t saved_im_next;
  logic saved_valid;
  saved_t saved_re;
  saved_t saved_im;
  guard_t quotient_re;
  guard_t quotient_im;
  logic tie_re;
  logic tie_im;
  word_t round_re;
  word_t round_im;
  logic clip_re;
  logic clip_im;

  if (K != 2 || K + 1 >= swr_pkg::MIN_LOG2N) begin : g_turn_check
    $error("swr_ifft_twiddle_const serves the stage after k = 2 only");
  end

  assign in_re_link = in_re;
  assign in_im_link = in_im;
  assign unused_form_l = next_form_l;
  assign unused_form_pos = next_form_pos;

  // Count the turn in sixteenths: (p mod 4) x (2 bit_2 + bit_3), one of 0 to
  // 4, 6 and 9. It is registered every cycle from the stage's next position,
  // as the stage registers the position itself.
  always_ff @(posedge clk) begin
    turn <= TURN_W'(next_form_pos[K-1:0]) * TURN_W'({next_form_pos[K], next_form_pos[K+1]});
  end

  // Choose the operands of the turn. With (c, s) the twiddle, re' = c re - s im
  // and im' = s re + c im. A turn past a quarter takes its first operand
  // turned by a quarter or a half, and the eighth turns add a second operand
  // at the same scale, so no operand needs a pre-add. The choice is decoded
  // in the step that forms the sample and registered with it.
  always_comb begin
    scale_t scale_next;
    scale_next = '0;
    operands_re_next = '{
        scale: '0,
        first_im: 1'b0,
        first_negate: 1'b0,
        second_im: 1'b1,
        second_negate: 1'b1
    };
    operands_im_next = '{
        scale: '0,
        first_im: 1'b1,
        first_negate: 1'b0,
        second_im: 1'b0,
        second_negate: 1'b0
    };
    unique case (turn)
      4'd1: begin
        scale_next = '{sixteenth: 1'b1, turning: 1'b1, second_sixteenth: 1'b1, default: 1'b0};
      end
      4'd2: begin
        scale_next = '{eighth: 1'b1, turning: 1'b1, second_eighth: 1'b1, default: 1'b0};
      end
      4'd3: begin
        scale_next = '{sixteenth: 1'b1, turning: 1'b1, second_sixteenth: 1'b1, default: 1'b0};
        operands_re_next = '{
            scale: '0,
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b0
        };
        operands_im_next = '{
            scale: '0,
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b1,
            second_negate: 1'b0
        };
      end
      4'd4: begin
        scale_next = '{less: 1'b1, default: 1'b0};
        operands_re_next = '{
            scale: '0,
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b0
        };
        operands_im_next = '{
            scale: '0,
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b0,
            second_negate: 1'b0
        };
      end
      4'd6: begin
        scale_next = '{eighth: 1'b1, turning: 1'b1, second_eighth: 1'b1, default: 1'b0};
        operands_re_next = '{
            scale: '0,
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b1
        };
        operands_im_next = '{
            scale: '0,
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b1,
            second_negate: 1'b1
        };
      end
      4'd9: begin
        scale_next = '{sixteenth: 1'b1, turning: 1'b1, second_sixteenth: 1'b1, default: 1'b0};
        operands_re_next = '{
            scale: '0,
            first_im: 1'b0,
            first_negate: 1'b1,
            second_im: 1'b1,
            second_negate: 1'b0
        };
        operands_im_next = '{
            scale: '0,
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b1
        };
      end
      default: begin
      end
    endcase
    operands_re_next.scale = scale_next;
    operands_im_next.scale = scale_next;
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      operands_re <= operands_re_next;
      operands_im <= operands_im_next;
    end
  end

  // Add three rows into a sum and a carry row
  function automatic void compress(full_t a, full_t b, full_t c, output full_t sum,
                                   output full_t carry);
    sum   = a ^ b ^ c;
    carry = ((a & b) | (a & c) | (b & c)) <<< 1;
  endfunction

  // Offset of the rows of one operand. A row is added as its W-bit operand
  // with the sign bit flipped, which is the operand plus 2^(W-1), so every
  // row lacks 2^(W-1) times its digit. A negative digit adds the inverted
  // operand, which lacks one times the digit, and a negated operand is only
  // inverted, which lacks the whole scale once.
  function automatic full_t offset(int unsigned plus, int unsigned minus, logic negate);
    full_t value;
    value = full_t'(minus) - ((full_t'(plus) + full_t'(minus)) <<< (W - 1));
    if (negate) begin
      value = value + full_t'(plus) - full_t'(minus);
    end
    return value;
  endfunction

  // Place a W-bit row at its digit
  function automatic full_t place(logic [W-1:0] row, int unsigned digit);
    return full_t'(row) <<< digit;
  endfunction

  // Multiply by shifts and adds, in signed digits:
  //   32767 = 2^15 - 1
  //   T[Q/4] = 30274 = 2^15 - 2^11 - 2^9 + 2^6 + 2^1
  //   T[Q/2] = 23170 = 2^15 - 2^13 - 2^11 + 2^9 + 2^7 + 2^1
  //   T[3Q/4] = 12540 = 2^14 - 2^12 + 2^8 - 2^2
  // The rows are reduced to a sum and a carry, and only the fraction is
  // added up in this step.
  function automatic saved_t turned(word_t re, word_t im, operands_t operands);
    scale_t scale_sel;
    logic [W-1:0] first;
    logic [W-1:0] second;
    full_t rows[ROWS];
    full_t constant;
    full_t level_1[9];
    full_t level_2[6];
    full_t level_3[4];
    full_t level_4[3];
    full_t sum;
    full_t carry;
    logic [FRAC_BITS:0] fraction;
    saved_t saved;

    scale_sel = operands.scale;
    first = (operands.first_im ? im : re) ^ {operands.first_negate ^ 1'b1, {(W - 1) {operands.first_negate}}};
    second = (operands.second_im ? im : re) ^ {operands.second_negate ^ 1'b1, {(W - 1) {operands.second_negate}}};

    // Rows of the first operand
    rows[0] = place(first, 15);
    rows[1] = scale_sel.less ? place(~first, 0) : scale_sel.turning ? place(~first, 11) : '0;
    rows[2] = scale_sel.sixteenth ? place(~first, 9) : scale_sel.eighth ? place(~first, 13) : '0;
    rows[3] = scale_sel.sixteenth ? place(first, 6) : scale_sel.eighth ? place(first, 9) : '0;
    rows[4] = scale_sel.turning ? place(first, 1) : '0;
    rows[5] = scale_sel.eighth ? place(first, 7) : '0;

    // Rows of the second operand
    rows[6] = scale_sel.second_eighth ? place(second, 15) :
        scale_sel.second_sixteenth ? place(second, 14) : '0;
    rows[7] = scale_sel.second_eighth ? place(~second, 13) :
        scale_sel.second_sixteenth ? place(~second, 12) : '0;
    rows[8] = scale_sel.second_eighth ? place(~second, 11) :
        scale_sel.second_sixteenth ? place(second, 8) : '0;
    rows[9] = scale_sel.second_eighth ? place(second, 9) :
        scale_sel.second_sixteenth ? place(~second, 2) : '0;
    rows[10] = scale_sel.second_eighth ? place(second, 7) : '0;
    rows[11] = scale_sel.second_eighth ? place(second, 1) : '0;

    // Constant row: the rounding offset and what the rows lack
    constant = ROUND_OFFSET;
    if (scale_sel.less) begin
      constant = constant + offset(LESS_PLUS, LESS_MINUS, operands.first_negate);
    end else if (scale_sel.sixteenth) begin
      constant = constant + offset(SIXTEENTH_PLUS, SIXTEENTH_MINUS, operands.first_negate);
    end else if (scale_sel.eighth) begin
      constant = constant + offset(EIGHTH_PLUS, EIGHTH_MINUS, operands.first_negate);
    end else begin
      constant = constant + offset(UNIT_PLUS, 0, operands.first_negate);
    end
    if (scale_sel.second_eighth) begin
      constant = constant + offset(EIGHTH_PLUS, EIGHTH_MINUS, operands.second_negate);
    end else if (scale_sel.second_sixteenth) begin
      constant = constant +
          offset(SECOND_SIXTEENTH_PLUS, SECOND_SIXTEENTH_MINUS, operands.second_negate);
    end

    // Reduce the rows to two, the constant joining in the second level
    for (int group = 0; group < 4; group++) begin
      compress(rows[3*group], rows[3*group+1], rows[3*group+2], level_1[2*group],
               level_1[2*group+1]);
    end
    level_1[8] = constant;
    for (int group = 0; group < 3; group++) begin
      compress(level_1[3*group], level_1[3*group+1], level_1[3*group+2], level_2[2*group],
               level_2[2*group+1]);
    end
    for (int group = 0; group < 2; group++) begin
      compress(level_2[3*group], level_2[3*group+1], level_2[3*group+2], level_3[2*group],
               level_3[2*group+1]);
    end
    compress(level_3[0], level_3[1], level_3[2], level_4[0], level_4[1]);
    level_4[2] = level_3[3];
    compress(level_4[0], level_4[1], level_4[2], sum, carry);

    // Resolve the fraction; a tie leaves all its bits zero after the offset
    fraction = (FRAC_BITS + 1)'(sum[FRAC_BITS-1:0]) + (FRAC_BITS + 1)'(carry[FRAC_BITS-1:0]);
    saved.sum = sum[FULL_W-1:FRAC_BITS];
    saved.carry = carry[FULL_W-1:FRAC_BITS];
    saved.fraction_carry = fraction[FRAC_BITS];
    saved.tie = (fraction[FRAC_BITS-1:0] == '0);
    return saved;
  endfunction

  // Turn straight from the stage's output register, with the operands
  // chosen in the step before
  assign data_re = in_re_link[W-1:0];
  assign data_im = in_im_link[W-1:0];
  assign saved_re_next = turned(data_re, data_im, operands_re);
  assign saved_im_next = turned(data_re, data_im, operands_im);

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      saved_valid <= 1'b0;
    end else if (adv) begin
      saved_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      saved_re <= saved_re_next;
      saved_im <= saved_im_next;
    end
  end

  // Register the quotient with two guard bits and the tie flag; the rotated
  // value stays below 2^(W+15) in magnitude, so the sums are kept modulo
  // 2^(W+17)
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= saved_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      quotient_re <= saved_re.sum + saved_re.carry + HIGH_W'(saved_re.fraction_carry);
      quotient_im <= saved_im.sum + saved_im.carry + HIGH_W'(saved_im.fraction_carry);
      tie_re <= saved_re.tie;
      tie_im <= saved_im.tie;
    end
  end

  // Make a tie even and clip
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
