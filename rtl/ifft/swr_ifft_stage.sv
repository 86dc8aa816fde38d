// IFFT butterfly stage

module swr_ifft_stage #(
    parameter  int unsigned LOG2N_MAX = 11,
    parameter  int unsigned K         = 0,
    parameter  int unsigned W_IN      = 16,
    parameter  int unsigned W_OUT     = 16,
    parameter  bit          HALVE     = 1'b1,
    parameter  int unsigned WMAX      = 20,
    parameter  int unsigned SEQ_W     = 3,
    localparam int unsigned POS_W     = LOG2N_MAX,
    localparam int unsigned L_W       = swr_pkg::LOG2N_W,
    localparam int unsigned DELAY     = 1 << K,
    localparam int unsigned HOLD_W    = W_IN + 1,
    localparam int unsigned PEND_W    = K + 2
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

  typedef logic signed [HOLD_W-1:0] hold_t;
  typedef logic signed [W_OUT-1:0] word_t;

  // Inputs at their own width; the upper link bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [W_IN-1:0] in_re_word;
  logic signed [W_IN-1:0] in_im_word;
  hold_t b_re;
  hold_t b_im;

  // Step decode
  logic active;
  logic first;
  logic rotate;
  logic group_end;
  logic do_fill;
  logic do_butterfly;
  logic do_pass;
  logic do_drain;
  logic do_pop;
  logic [1:0] shift;

  // Pending differences of the last group
  logic [PEND_W-1:0] pend_count;
  logic [POS_W-1:0] pend_pos;
  logic [L_W-1:0] pend_l;
  logic [SEQ_W-1:0] pend_seq;

  // Delay line head, with the two write stages as bypass
  logic store_nonempty;
  /* verilator lint_off UNUSEDSIGNAL */  // RAM line head status is checked by the bound checker
  logic store_head_valid;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [2*W_OUT-1:0] store_head;
  logic store_push;
  logic store_pop;
  hold_t head_re;
  hold_t head_im;
  logic [1:0] head_shift;
  logic cancel_r2;
  logic cancel_r1;

  // Butterfly
  hold_t sum_re;
  hold_t sum_im;
  hold_t diff_re;
  hold_t diff_im;

  // First register: unrounded output and push values
  logic r1_out_valid;
  hold_t r1_out_re;
  hold_t r1_out_im;
  logic [1:0] r1_out_shift;
  logic [POS_W-1:0] r1_out_pos;
  logic [L_W-1:0] r1_out_l;
  logic [SEQ_W-1:0] r1_out_seq;
  logic r1_push_valid;
  hold_t r1_push_re;
  hold_t r1_push_im;
  logic [1:0] r1_push_shift;
  logic [SEQ_W-1:0] r1_push_seq;

  // Second register: rounded and saturated
  logic r2_out_valid;
  word_t r2_out_re;
  word_t r2_out_im;
  logic [POS_W-1:0] r2_out_pos;
  logic [L_W-1:0] r2_out_l;
  logic [SEQ_W-1:0] r2_out_seq;
  logic r2_push_valid;
  word_t r2_push_re;
  word_t r2_push_im;

  word_t out_round_re;
  word_t out_round_im;
  word_t push_round_re;
  word_t push_round_im;
  logic out_sat;
  logic push_sat;

  // Round half to even by 0, 1 or 2 bits
  function automatic hold_t round_even(hold_t value, logic [1:0] bits);
    hold_t quotient;
    logic  up;
    quotient = value >>> bits;
    unique case (bits)
      2'd1: up = value[0] && value[1];
      2'd2: up = value[1] && (value[0] || value[2]);
      default: up = 1'b0;
    endcase
    return quotient + hold_t'(up);
  endfunction

  // Clip to the output word and flag a change
  function automatic word_t clip(hold_t value, output logic clipped);
    hold_t top;
    hold_t bottom;
    top = hold_t'({1'b0, {(W_OUT - 1) {1'b1}}});
    bottom = -top - hold_t'(1);
    clipped = (value > top) || (value < bottom);
    if (value > top) begin
      return word_t'(top);
    end else if (value < bottom) begin
      return word_t'(bottom);
    end
    return word_t'(value);
  endfunction

  assign in_re_link = in_re;
  assign in_im_link = in_im;
  assign in_re_word = in_re_link[W_IN-1:0];
  assign in_im_word = in_im_link[W_IN-1:0];

  // Decode the step from the input position and size
  assign active = in_valid && (in_l > L_W'(K));
  assign first = (in_l == L_W'(K + 1));
  assign group_end = (in_pos[K:0] == '1);
  assign do_drain = (pend_count != '0);
  assign do_fill = active && !in_pos[K];
  assign do_butterfly = active && in_pos[K];
  assign do_pass = in_valid && !active;
  assign do_pop = do_drain || do_butterfly;
  assign shift = 2'(HALVE) + 2'(first);

  if ((K % 2 == 0) && (K + 1 < LOG2N_MAX)) begin : g_rotate
    assign rotate = in_pos[K+1];
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  // Multiply the second operand by j where the stage pair asks for it
  assign b_re = rotate ? -hold_t'(in_im_word) : hold_t'(in_re_word);
  assign b_im = rotate ? hold_t'(in_re_word) : hold_t'(in_im_word);

  // Pick the oldest entry: storage, then the second and first registers.
  // Entries reach the line two steps after they are formed, so the lines of
  // one and two samples take their partner straight from these registers.
  assign cancel_r2 = adv && do_pop && !store_nonempty && r2_push_valid;
  assign cancel_r1 = adv && do_pop && !store_nonempty && !r2_push_valid;
  assign store_pop = adv && do_pop && store_nonempty;
  assign store_push = adv && r2_push_valid && !cancel_r2;

  always_comb begin
    if (store_nonempty) begin
      head_re = hold_t'($signed(store_head[W_OUT-1:0]));
      head_im = hold_t'($signed(store_head[2*W_OUT-1:W_OUT]));
      head_shift = 2'd0;
    end else if (r2_push_valid) begin
      head_re = hold_t'(r2_push_re);
      head_im = hold_t'(r2_push_im);
      head_shift = 2'd0;
    end else begin
      head_re = r1_push_re;
      head_im = r1_push_im;
      head_shift = r1_push_shift;
    end
  end

  // Form the sum and difference; the first stage swaps the difference
  assign sum_re  = head_re + b_re;
  assign sum_im  = head_im + b_im;
  assign diff_re = first ? b_re - head_re : head_re - b_re;
  assign diff_im = first ? b_im - head_im : head_im - b_im;

  // Track the differences waiting to leave
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      pend_count <= '0;
    end else if (adv) begin
      if (do_drain) begin
        pend_count <= pend_count - 1'b1;
      end else if (do_butterfly && group_end) begin
        pend_count <= PEND_W'(DELAY);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      if (do_drain) begin
        pend_pos <= pend_pos + 1'b1;
      end else if (do_butterfly && group_end) begin
        pend_pos <= in_pos - POS_W'(DELAY - 1);
        pend_l   <= in_l;
        pend_seq <= in_seq;
      end
    end
  end

  // Load the first register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      r1_out_valid  <= 1'b0;
      r1_push_valid <= 1'b0;
    end else if (adv) begin
      r1_out_valid  <= do_drain || do_butterfly || do_pass;
      r1_push_valid <= do_fill || do_butterfly;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      if (do_drain) begin
        r1_out_re <= head_re;
        r1_out_im <= head_im;
        r1_out_shift <= head_shift;
        r1_out_pos <= pend_pos;
        r1_out_l <= pend_l;
        r1_out_seq <= pend_seq;
      end else if (do_butterfly) begin
        r1_out_re <= sum_re;
        r1_out_im <= sum_im;
        r1_out_shift <= shift;
        r1_out_pos <= in_pos - POS_W'(DELAY);
        r1_out_l <= in_l;
        r1_out_seq <= in_seq;
      end else begin
        r1_out_re <= hold_t'(in_re_word);
        r1_out_im <= hold_t'(in_im_word);
        r1_out_shift <= 2'd0;
        r1_out_pos <= in_pos;
        r1_out_l <= in_l;
        r1_out_seq <= in_seq;
      end
      if (do_butterfly) begin
        r1_push_re <= diff_re;
        r1_push_im <= diff_im;
        r1_push_shift <= shift;
      end else begin
        r1_push_re <= hold_t'(in_re_word);
        r1_push_im <= hold_t'(in_im_word);
        r1_push_shift <= 2'd0;
      end
      r1_push_seq <= in_seq;
    end
  end

  // Round and saturate into the second register
  always_comb begin
    logic clip_re;
    logic clip_im;
    logic clip_push_re;
    logic clip_push_im;
    out_round_re = clip(round_even(r1_out_re, r1_out_shift), clip_re);
    out_round_im = clip(round_even(r1_out_im, r1_out_shift), clip_im);
    push_round_re = clip(round_even(r1_push_re, r1_push_shift), clip_push_re);
    push_round_im = clip(round_even(r1_push_im, r1_push_shift), clip_push_im);
    out_sat = r1_out_valid && (clip_re || clip_im);
    push_sat = r1_push_valid && (clip_push_re || clip_push_im);
  end

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      r2_out_valid  <= 1'b0;
      r2_push_valid <= 1'b0;
    end else begin
      if (adv) begin
        r2_out_valid  <= r1_out_valid;
        r2_push_valid <= r1_push_valid && !cancel_r1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      r2_out_re  <= out_round_re;
      r2_out_im  <= out_round_im;
      r2_out_pos <= r1_out_pos;
      r2_out_l   <= r1_out_l;
      r2_out_seq <= r1_out_seq;
      r2_push_re <= push_round_re;
      r2_push_im <= push_round_im;
    end
  end

  // Report a saturation in the step that stores it
  assign ovf_event = adv && (out_sat || push_sat);
  assign ovf_seq   = out_sat ? r1_out_seq : r1_push_seq;

  // Delay line storage. The 128-sample line is given a RAM of twice its size,
  // because at 4,096 bits it would otherwise be built from about 12,000 cells.
  if (DELAY >= 128) begin : g_ram_line
    swr_ifft_dline #(
        .DEPTH    (DELAY),
        .WIDTH    (2 * W_OUT),
        .RAM_WORDS((DELAY == 128) ? DELAY : DELAY / 2)
    ) u_line (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .push      (store_push),
        .push_data ({r2_push_im, r2_push_re}),
        .pop       (store_pop),
        .head_valid(store_head_valid),
        .head_data (store_head),
        .nonempty  (store_nonempty)
    );
  end else if (DELAY == 1) begin : g_single_line
    logic held;
    logic [2*W_OUT-1:0] held_word;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        held <= 1'b0;
      end else if (store_push) begin
        held <= 1'b1;
      end else if (store_pop) begin
        held <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (store_push) begin
        held_word <= {r2_push_im, r2_push_re};
      end
    end

    assign store_head_valid = held;
    assign store_head = held_word;
    assign store_nonempty = held;
  end else begin : g_flop_line
    /* verilator lint_off UNUSEDSIGNAL */  // the line never holds more than its delay
    logic fifo_in_ready;
    logic [$clog2(DELAY + 1)-1:0] fifo_level;
    /* verilator lint_on UNUSEDSIGNAL */

    swr_fifo #(
        .WIDTH(2 * W_OUT),
        .DEPTH(DELAY)
    ) u_line (
        .clk      (clk),
        .rst_n    (rst_n),
        .flush    (clear),
        .in_valid (store_push),
        .in_ready (fifo_in_ready),
        .in_data  ({r2_push_im, r2_push_re}),
        .out_valid(store_head_valid),
        .out_ready(store_pop),
        .out_data (store_head),
        .level    (fifo_level)
    );

    assign store_nonempty = store_head_valid;
  end

  // Present the output at the link width
  assign out_valid = r2_out_valid;
  assign out_re = WMAX'(r2_out_re);
  assign out_im = WMAX'(r2_out_im);
  assign out_pos = r2_out_pos;
  assign out_l = r2_out_l;
  assign out_seq = r2_out_seq;

endmodule
