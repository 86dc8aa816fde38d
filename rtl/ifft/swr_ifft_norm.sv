// IFFT output normalizer

module swr_ifft_norm #(
    parameter  int unsigned LOG2N_MAX = 11,
    parameter  int unsigned W_IN      = 20,
    parameter  int unsigned W_OUT     = 18,
    parameter  int unsigned SEQ_W     = 3,
    localparam int unsigned POS_W     = LOG2N_MAX,
    localparam int unsigned L_W       = swr_pkg::LOG2N_W
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    adv,
    input  logic                    in_valid,
    input  logic signed [ W_IN-1:0] in_re,
    input  logic signed [ W_IN-1:0] in_im,
    input  logic        [POS_W-1:0] in_pos,
    input  logic        [  L_W-1:0] in_l,
    input  logic        [SEQ_W-1:0] in_seq,
    input  logic        [      1:0] shift,
    output logic                    in_last,
    output logic                    out_valid,
    output logic signed [W_OUT-1:0] out_re,
    output logic signed [W_OUT-1:0] out_im,
    output logic        [POS_W-1:0] out_idx,
    output logic                    out_last,
    output logic        [SEQ_W-1:0] out_seq,
    output logic                    out_sat,
    output logic                    ovf_event,
    output logic        [SEQ_W-1:0] ovf_seq
);

  typedef logic signed [W_IN-1:0] wide_t;
  typedef logic signed [W_OUT-1:0] word_t;

  word_t round_re;
  word_t round_im;
  logic sat_now;
  logic [POS_W-1:0] reversed;
  logic [POS_W-1:0] last_pos;

  // Round half to even by the block's shift, then saturate
  function automatic word_t scale(wide_t value, logic [1:0] bits, output logic clipped);
    wide_t quotient;
    wide_t rest;
    wide_t half;
    logic  up;
    wide_t top;
    wide_t bottom;
    quotient = value >>> bits;
    rest = value - (quotient <<< bits);
    half = (bits == 2'd0) ? wide_t'(0) : wide_t'(1) <<< (bits - 2'd1);
    up = (bits != 2'd0) && ((rest > half) || ((rest == half) && quotient[0]));
    quotient = quotient + wide_t'(up);
    top = wide_t'({1'b0, {(W_OUT - 1) {1'b1}}});
    bottom = -top - wide_t'(1);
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
    round_re = scale(in_re, shift, clip_re);
    round_im = scale(in_im, shift, clip_im);
    sat_now  = in_valid && (clip_re || clip_im);
  end

  // Reverse the position over the block's bits to get the time index
  always_comb begin
    logic [POS_W-1:0] mirrored;
    for (int bit_index = 0; bit_index < POS_W; bit_index++) begin
      mirrored[bit_index] = in_pos[POS_W-1-bit_index];
    end
    reversed = mirrored >> (L_W'(POS_W) - in_l);
  end

  assign last_pos = POS_W'((1 << in_l) - 1);
  assign in_last  = in_valid && (in_pos == last_pos);

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      out_re   <= round_re;
      out_im   <= round_im;
      out_idx  <= reversed;
      out_last <= in_last;
      out_seq  <= in_seq;
      out_sat  <= sat_now;
    end
  end

  assign ovf_event = adv && sat_now;
  assign ovf_seq   = in_seq;

endmodule
