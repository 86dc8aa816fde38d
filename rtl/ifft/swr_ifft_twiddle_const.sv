// IFFT sixteenth-turn rotator

module swr_ifft_twiddle_const #(
    parameter  int unsigned LOG2N_MAX = 11,
    parameter  int unsigned K         = 2,
    parameter  int unsigned W         = 19,
    parameter  int unsigned WMAX      = 20,
    localparam int unsigned POS_W     = LOG2N_MAX,
    localparam int unsigned L_W       = swr_pkg::LOG2N_W,
    localparam int unsigned TURN_W    = 4,
    localparam int unsigned SIDE_W    = W + 1,
    localparam int unsigned FULL_W    = W + 17,
    localparam int unsigned FRAC_BITS = 15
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
  typedef logic signed [SIDE_W-1:0] side_t;
  typedef logic signed [FULL_W-1:0] full_t;
  typedef logic signed [W+1:0] guard_t;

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

  // Operands of one output part: scale x first + second x (T[Q/2] or T[3Q/4])
  typedef struct packed {
    logic first_im;
    logic first_negate;
    logic second_im;
    logic second_negate;
  } operands_t;

  localparam int unsigned ROWS = 12;
  localparam full_t ROUND_OFFSET = full_t'(1) <<< (FRAC_BITS - 1);

  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  logic [L_W-1:0] unused_form_l;
  logic [POS_W-1:0] unused_form_pos;
  /* verilator lint_on UNUSEDSIGNAL */

  // Turn of the sample the stage forms, and the operands it selects
  logic [TURN_W-1:0] turn;
  scale_t scale_next;
  operands_t operands_re_next;
  operands_t operands_im_next;
  scale_t scale;
  operands_t operands_re;
  operands_t operands_im;

  // Signed operands, then the sums
  word_t data_re;
  word_t data_im;
  side_t minus_re;
  side_t minus_im;
  logic operand_valid;
  scale_t operand_scale;
  side_t first_re;
  side_t second_re;
  side_t first_im;
  side_t second_im;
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
    scale_next = '0;
    operands_re_next = '{
        first_im: 1'b0,
        first_negate: 1'b0,
        second_im: 1'b1,
        second_negate: 1'b1
    };
    operands_im_next = '{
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
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b0
        };
        operands_im_next = '{
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b1,
            second_negate: 1'b0
        };
      end
      4'd4: begin
        scale_next = '{less: 1'b1, default: 1'b0};
        operands_re_next = '{
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b0
        };
        operands_im_next = '{
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b0,
            second_negate: 1'b0
        };
      end
      4'd6: begin
        scale_next = '{eighth: 1'b1, turning: 1'b1, second_eighth: 1'b1, default: 1'b0};
        operands_re_next = '{
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b1
        };
        operands_im_next = '{
            first_im: 1'b0,
            first_negate: 1'b0,
            second_im: 1'b1,
            second_negate: 1'b1
        };
      end
      4'd9: begin
        scale_next = '{sixteenth: 1'b1, turning: 1'b1, second_sixteenth: 1'b1, default: 1'b0};
        operands_re_next = '{
            first_im: 1'b0,
            first_negate: 1'b1,
            second_im: 1'b1,
            second_negate: 1'b0
        };
        operands_im_next = '{
            first_im: 1'b1,
            first_negate: 1'b1,
            second_im: 1'b0,
            second_negate: 1'b1
        };
      end
      default: begin
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      scale <= scale_next;
      operands_re <= operands_re_next;
      operands_im <= operands_im_next;
    end
  end

  // Select and negate the operands of both parts, and register them, so
  // that the sums start at flops
  assign data_re  = in_re_link[W-1:0];
  assign data_im  = in_im_link[W-1:0];
  assign minus_re = -side_t'(data_re);
  assign minus_im = -side_t'(data_im);

  function automatic side_t pick(logic take_im, logic negate, word_t re, word_t im,
                                 side_t re_negated, side_t im_negated);
    unique case ({
      take_im, negate
    })
      2'b00:   return side_t'(re);
      2'b01:   return re_negated;
      2'b10:   return side_t'(im);
      default: return im_negated;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      operand_valid <= 1'b0;
    end else if (adv) begin
      operand_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      operand_scale <= scale;
      first_re <= pick(
          operands_re.first_im, operands_re.first_negate, data_re, data_im, minus_re, minus_im
      );
      second_re <= pick(
          operands_re.second_im, operands_re.second_negate, data_re, data_im, minus_re, minus_im
      );
      first_im <= pick(
          operands_im.first_im, operands_im.first_negate, data_re, data_im, minus_re, minus_im
      );
      second_im <= pick(
          operands_im.second_im, operands_im.second_negate, data_re, data_im, minus_re, minus_im
      );
    end
  end

  // Multiply by shifts and adds, in signed digits:
  //   32767 = 2^15 - 1
  //   T[Q/4] = 30274 = 2^15 - 2^11 - 2^9 + 2^6 + 2^1
  //   T[Q/2] = 23170 = 2^15 - 2^13 - 2^11 + 2^9 + 2^7 + 2^1
  //   T[3Q/4] = 12540 = 2^14 - 2^12 + 2^8 - 2^2
  // A negative row is inverted, and its one is added with the rounding
  // offset: one row at 32767, four at the other scales.
  function automatic full_t turned(side_t first_part, side_t second_part, scale_t scale_sel);
    full_t first;
    full_t second;
    full_t rows[ROWS];
    full_t sum;
    first = full_t'(first_part);
    second = full_t'(second_part);

    // Rows of the first operand
    rows[0] = first <<< 15;
    rows[1] = scale_sel.less ? ~first : scale_sel.turning ? ~(first <<< 11) : '0;
    rows[2] = scale_sel.sixteenth ? ~(first <<< 9) : scale_sel.eighth ? ~(first <<< 13) : '0;
    rows[3] = scale_sel.sixteenth ? first <<< 6 : scale_sel.eighth ? first <<< 9 : '0;
    rows[4] = scale_sel.turning ? first <<< 1 : '0;
    rows[5] = scale_sel.eighth ? first <<< 7 : '0;

    // Rows of the second operand
    rows[6] = scale_sel.second_eighth ? second <<< 15 : scale_sel.second_sixteenth ? second <<< 14 : '0;
    rows[7] = scale_sel.second_eighth ? ~(second <<< 13) :
        scale_sel.second_sixteenth ? ~(second <<< 12) : '0;
    rows[8] = scale_sel.second_eighth ? ~(second <<< 11) :
        scale_sel.second_sixteenth ? second <<< 8 : '0;
    rows[9] = scale_sel.second_eighth ? second <<< 9 :
        scale_sel.second_sixteenth ? ~(second <<< 2) : '0;
    rows[10] = scale_sel.second_eighth ? second <<< 7 : '0;
    rows[11] = scale_sel.second_eighth ? second <<< 1 : '0;

    sum = ROUND_OFFSET + (scale_sel.less ? full_t'(1) : scale_sel.turning ? full_t'(4) : '0);
    for (int row = 0; row < ROWS; row++) begin
      sum = sum + rows[row];
    end
    return sum;
  endfunction

  assign full_re = turned(first_re, second_re, operand_scale);
  assign full_im = turned(first_im, second_im, operand_scale);

  // Register the quotient with two guard bits and the tie flag; the rotated
  // value stays below 2^(W+15) in magnitude, so the sums are kept modulo
  // 2^(W+17)
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= operand_valid;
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
