// IFFT output normalizer

module swr_ifft_norm #(
    parameter  int unsigned LOG2N_MAX  = 11,
    parameter  int unsigned W_IN       = 20,
    parameter  int unsigned W_OUT      = 18,
    parameter  int unsigned MAX_BLOCKS = 4,
    localparam int unsigned SEQ_W      = $clog2(MAX_BLOCKS),
    localparam int unsigned POS_W      = LOG2N_MAX,
    localparam int unsigned L_W        = swr_pkg::LOG2N_W
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 adv,
    input  logic [MAX_BLOCKS-1:0][      L_W-1:0] sizes,
    input  logic [MAX_BLOCKS-1:0][          1:0] shifts,
    input  logic                                 in_valid,
    input  logic signed          [     W_IN-1:0] in_re,
    input  logic signed          [     W_IN-1:0] in_im,
    output logic signed          [    W_OUT-1:0] out_re,
    output logic signed          [    W_OUT-1:0] out_im,
    output logic                 [    POS_W-1:0] out_idx,
    output logic                                 out_last,
    output logic                 [    SEQ_W-1:0] out_seq,
    output logic                                 out_sat
);

  localparam int unsigned SHIFTS = 4;

  typedef logic signed [W_IN-1:0] wide_t;
  typedef logic signed [W_OUT-1:0] word_t;

  logic [POS_W-1:0] pos;
  logic [SEQ_W-1:0] seq;
  logic [SEQ_W-1:0] seq_load;
  logic [L_W-1:0] size;
  logic [SHIFTS-1:0] shift_hot;
  logic clip_re;
  logic clip_im;

  // Round half to even by the block's shift, then saturate. The value is
  // shifted before the rounding adds its one, so that the wide shift select
  // stays off the carry chain. The bits shifted out and the quotient's lowest
  // bit decide the round-up.
  function automatic word_t scale(wide_t value, logic [SHIFTS-1:0] hot, output logic clipped);
    wide_t shifted;
    wide_t half;
    wide_t quarter;
    wide_t eighth;
    logic round_up;
    logic signed [W_IN:0] quotient;
    half = value >>> 1;
    quarter = value >>> 2;
    eighth = value >>> 3;
    shifted = ({W_IN{hot[0]}} & value) | ({W_IN{hot[1]}} & half) | ({W_IN{hot[2]}} & quarter) |
        ({W_IN{hot[3]}} & eighth);
    round_up = (hot[1] && value[0] && value[1]) || (hot[2] && value[1] && (value[0] || value[2])) ||
        (hot[3] && value[2] && (value[0] || value[1] || value[3]));
    quotient = (W_IN + 1)'(shifted);
    quotient = quotient + (W_IN + 1)'(round_up);
    clipped = (quotient[W_IN:W_OUT-1] != '0) && (quotient[W_IN:W_OUT-1] != '1);
    if (clipped) begin
      return quotient[W_IN] ? word_t'({1'b1, {(W_OUT - 1) {1'b0}}}) : word_t'({1'b0, {(W_OUT - 1) {1'b1}}});
    end
    return word_t'(quotient);
  endfunction

  // Count the samples of every block
  assign out_last = (pos == POS_W'((32'd1 << size) - 32'd1));

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pos <= '0;
    end else if (adv && in_valid) begin
      pos <= out_last ? '0 : pos + 1'b1;
    end
  end

  // Look up the block's size and shift one step ahead, so that the rounding
  // starts at flops. A block's entries are written before its first sample
  // gets here, because every output needs the block's last input.
  assign seq_load = (!rst_n || clear) ? '0 : seq + SEQ_W'(adv && in_valid && out_last);

  always_ff @(posedge clk) begin
    seq   <= seq_load;
    size  <= sizes[seq_load];
    for (int bits = 0; bits < SHIFTS; bits++) begin
      shift_hot[bits] <= (shifts[seq_load] == 2'(bits));
    end
  end

  assign out_seq = seq;

  // Reverse the position over the block's bits to get the time index
  always_comb begin
    logic [POS_W-1:0] mirrored;
    for (int bit_index = 0; bit_index < POS_W; bit_index++) begin
      mirrored[bit_index] = pos[POS_W-1-bit_index];
    end
    out_idx = mirrored >> (L_W'(POS_W) - size);
  end

  always_comb begin
    out_re = scale(in_re, shift_hot, clip_re);
    out_im = scale(in_im, shift_hot, clip_im);
  end
  assign out_sat = in_valid && (clip_re || clip_im);

endmodule
