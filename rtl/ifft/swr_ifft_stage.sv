// IFFT butterfly stage

module swr_ifft_stage #(
    parameter  int unsigned LOG2N_MAX  = 11,
    parameter  int unsigned K          = 0,
    parameter  int unsigned W_IN       = 16,
    parameter  int unsigned W_OUT      = 16,
    parameter  bit          HALVE      = 1'b1,
    parameter  int unsigned WMAX       = 20,
    parameter  int unsigned MAX_BLOCKS = 4,
    parameter  bit          SUM_OUT    = 1'b0,
    localparam int unsigned SEQ_W      = $clog2(MAX_BLOCKS),
    localparam int unsigned POS_W      = LOG2N_MAX,
    localparam int unsigned L_W        = swr_pkg::LOG2N_W,
    localparam int unsigned DELAY      = 1 << K,
    localparam int unsigned LINE_W     = 2 * W_OUT,
    localparam int unsigned HOLD_W     = W_IN + 2,
    localparam int unsigned SUM_LOW_W  = 10,
    // Every block uses the stages below its smallest size, and none starts there
    localparam bit          USED       = K < swr_pkg::MIN_LOG2N,
    localparam bit          CAN_FIRST  = K + 1 >= swr_pkg::MIN_LOG2N
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 clear,
    input  logic                                 adv,
    input  logic [MAX_BLOCKS-1:0][      L_W-1:0] sizes_next,
    input  logic                                 in_valid,
    input  logic signed          [     WMAX-1:0] in_re,
    input  logic signed          [     WMAX-1:0] in_im,
    input  logic                                 in_sat,
    output logic                                 out_valid,
    output logic signed          [     WMAX-1:0] out_re,
    output logic signed          [     WMAX-1:0] out_im,
    output logic                 [     WMAX+1:0] out_sum,
    output logic                 [    POS_W-1:0] next_form_pos,
    output logic                 [      L_W-1:0] next_form_l,
    output logic                                 ovf_event,
    output logic                 [    SEQ_W-1:0] ovf_seq
);

  typedef logic signed [HOLD_W-1:0] hold_t;
  typedef logic signed [W_OUT-1:0] word_t;

  // Inputs at their own width; the upper link bits only repeat the sign
  /* verilator lint_off UNUSEDSIGNAL */
  logic signed [WMAX-1:0] in_re_link;
  logic signed [WMAX-1:0] in_im_link;
  logic [LINE_W-1:0] line_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic signed [W_IN-1:0] x_re;
  logic signed [W_IN-1:0] x_im;
  logic signed [W_IN-1:0] a_re;
  logic signed [W_IN-1:0] a_im;

  // Position counters of the input and output sides
  logic [POS_W-1:0] in_pos;
  logic [POS_W-1:0] in_pos_next;
  logic [SEQ_W-1:0] in_seq;
  logic [SEQ_W-1:0] in_seq_next;
  logic [SEQ_W-1:0] in_seq_load;
  logic [L_W-1:0] in_size;
  logic [L_W-1:0] in_l;
  logic in_end;
  logic [POS_W-1:0] out_pos;
  logic [POS_W-1:0] out_pos_next;
  logic [SEQ_W-1:0] out_seq;
  logic [SEQ_W-1:0] out_seq_next;
  logic [SEQ_W-1:0] out_seq_load;
  logic [L_W-1:0] out_size;
  logic [L_W-1:0] out_l;
  logic out_end;

  // Step decode
  logic in_active;
  logic out_active;
  logic first;
  logic rotate;
  logic do_fill;
  logic do_butterfly;
  logic do_pass;
  logic do_drain;
  logic form;
  logic [1:0] shift;

  // Butterfly results
  word_t sum_re;
  word_t sum_im;
  word_t diff_re;
  word_t diff_im;
  logic sum_sat;
  logic diff_sat;
  word_t next_re;
  word_t next_im;

  // Delay line
  logic line_push;
  logic line_pop;
  logic [LINE_W-1:0] line_data;
  /* verilator lint_off UNUSEDSIGNAL */  // the RAM line's head status is checked by the bound checker
  logic line_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic [POS_W-1:0] last_of(logic [L_W-1:0] l);
    return POS_W'((32'd1 << l) - 32'd1);
  endfunction

  // Add or subtract, then round half to even by the step's shift and clip.
  // Rounding up adds one at the shift, which the low bits decide alone, so
  // the sum is formed with and without that one in parallel and the low bits
  // pick between them; no increment sits ahead of the carry chain.
  function automatic word_t butterfly(hold_t p, hold_t q, logic subtract, logic [1:0] bits,
                                      output logic clipped);
    logic [2:0] low;
    logic round_up;
    hold_t plain;
    hold_t raised;
    hold_t value;
    low = subtract ? p[2:0] - q[2:0] : p[2:0] + q[2:0];
    unique case (bits)
      2'd1: round_up = low[0] && low[1];
      2'd2: round_up = low[1] && (low[0] || low[2]);
      default: round_up = 1'b0;
    endcase
    plain   = subtract ? p - q : p + q;
    raised  = (subtract ? p - q : p + q) + (hold_t'(1) <<< bits);
    value   = (round_up ? raised : plain) >>> bits;
    clipped = (value[HOLD_W-1:W_OUT-1] != '0) && (value[HOLD_W-1:W_OUT-1] != '1);
    if (clipped) begin
      return value[HOLD_W-1] ? word_t'({1'b1, {(W_OUT - 1) {1'b0}}}) : word_t'({1'b0, {(W_OUT - 1) {1'b1}}});
    end
    return word_t'(value);
  endfunction

  assign in_re_link = in_re;
  assign in_im_link = in_im;
  assign x_re = in_re_link[W_IN-1:0];
  assign x_im = in_im_link[W_IN-1:0];

  // Butterfly partners are input samples, so they fit the input width
  assign a_re = line_head[W_IN-1:0];
  assign a_im = line_head[W_OUT+W_IN-1:W_OUT];

  // Decode the step. Outputs leave in position order, so the output side
  // drains the differences of a group by itself while its position is in
  // the second half of the group.
  assign do_fill = in_valid && in_active && !in_pos[K];
  assign do_butterfly = in_valid && in_active && in_pos[K];
  assign do_pass = in_valid && !in_active;
  assign do_drain = out_active && out_pos[K];
  assign form = do_drain || do_butterfly || do_pass;
  assign shift = 2'(HALVE) + 2'(first);

  // Count both sides through every block
  assign in_end = (in_pos == last_of(in_l));
  assign out_end = (out_pos == last_of(out_l));
  assign in_seq_next = in_seq + SEQ_W'(adv && in_valid && in_end);
  assign out_seq_next = out_seq + SEQ_W'(adv && form && out_end);

  always_comb begin
    in_pos_next = in_pos;
    if (!rst_n || clear) begin
      in_pos_next = '0;
    end else if (adv && in_valid) begin
      in_pos_next = in_end ? '0 : in_pos + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    in_pos <= in_pos_next;
  end

  // Register the j b decode from the next position, so that its wide fan-out
  // starts at a flop of its own. It is read only by a butterfly, in the second
  // half of a group, and holds that half's bit as well, which differs from the
  // counter bit and keeps synthesis from merging the two flops.
  if ((K % 2 == 0) && (K + 1 < LOG2N_MAX)) begin : g_rotate
    always_ff @(posedge clk) begin
      rotate <= in_pos_next[K+1] && in_pos_next[K];
    end
  end else begin : g_no_rotate
    assign rotate = 1'b0;
  end

  always_comb begin
    out_pos_next = out_pos;
    if (!rst_n || clear) begin
      out_pos_next = '0;
    end else if (adv && form) begin
      out_pos_next = out_end ? '0 : out_pos + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    out_pos <= out_pos_next;
  end

  // Look up the block sizes one step ahead, so that the decode starts at flops.
  // The table's entry for a block is written before its first sample gets here.
  assign in_seq_load = (!rst_n || clear) ? '0 : in_seq_next;
  assign out_seq_load = (!rst_n || clear) ? '0 : out_seq_next;
  assign in_size = sizes_next[in_seq_load];
  assign out_size = sizes_next[out_seq_load];

  always_ff @(posedge clk) begin
    in_seq <= in_seq_load;
    out_seq <= out_seq_load;
    in_l <= in_size;
    out_l <= out_size;
    in_active <= USED || (in_size > L_W'(K));
    first <= CAN_FIRST && (in_size == L_W'(K + 1));
    out_active <= USED || (out_size > L_W'(K));
  end

  // Give the rotator the position and size of the next step, so that it can
  // register its angle ahead of the step that forms the sample
  assign next_form_pos = out_pos_next;
  assign next_form_l   = out_size;

  // Form the sum and difference; j b swaps the parts and the first stage
  // turns the difference round
  always_comb begin
    hold_t p_re;
    hold_t p_im;
    hold_t q_re;
    hold_t q_im;
    logic clip_sum_re;
    logic clip_sum_im;
    logic clip_diff_re;
    logic clip_diff_im;
    p_re = hold_t'(a_re);
    p_im = hold_t'(a_im);
    q_re = rotate ? hold_t'(x_im) : hold_t'(x_re);
    q_im = rotate ? hold_t'(x_re) : hold_t'(x_im);
    sum_re = butterfly(p_re, q_re, rotate, shift, clip_sum_re);
    sum_im = butterfly(p_im, q_im, 1'b0, shift, clip_sum_im);
    if (first) begin
      diff_re = butterfly(q_re, p_re, 1'b1, shift, clip_diff_re);
      diff_im = butterfly(q_im, p_im, 1'b1, shift, clip_diff_im);
    end else begin
      diff_re = butterfly(p_re, q_re, !rotate, shift, clip_diff_re);
      diff_im = butterfly(p_im, q_im, 1'b1, shift, clip_diff_im);
    end
    sum_sat  = clip_sum_re || clip_sum_im;
    diff_sat = clip_diff_re || clip_diff_im;
  end

  // Output register
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      out_valid <= 1'b0;
    end else if (adv) begin
      out_valid <= form;
    end
  end

  // Select the output of the step
  always_comb begin
    if (do_drain) begin
      next_re = $signed(line_head[W_OUT-1:0]);
      next_im = $signed(line_head[LINE_W-1:W_OUT]);
    end else if (do_butterfly) begin
      next_re = sum_re;
      next_im = sum_im;
    end else begin
      next_re = W_OUT'(x_re);
      next_im = W_OUT'(x_im);
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      out_re <= WMAX'(next_re);
      out_im <= WMAX'(next_im);
    end
  end

  // Register re + im for a three-multiplier rotator behind the stage. Its
  // pre-add and first product did not fit one step together. The sum is
  // kept as two halves added apart, a signed upper half and the lower ten
  // bits with their carry, so that no carry chain crosses the word.
  if (SUM_OUT) begin : g_sum
    localparam int unsigned HIGH_W = W_OUT - SUM_LOW_W + 1;

    logic signed [HIGH_W-1:0] sum_high;
    logic [SUM_LOW_W:0] sum_low;

    assign sum_high = HIGH_W'(next_re >>> SUM_LOW_W) + HIGH_W'(next_im >>> SUM_LOW_W);
    assign sum_low = (SUM_LOW_W + 1)'(next_re[SUM_LOW_W-1:0]) +
        (SUM_LOW_W + 1)'(next_im[SUM_LOW_W-1:0]);

    always_ff @(posedge clk) begin
      if (adv) begin
        out_sum <= {(WMAX - SUM_LOW_W + 1)'(sum_high), sum_low};
      end
    end
  end else begin : g_no_sum
    assign out_sum = '0;
  end

  // Report a saturation here or in the rotator before, against the input block
  assign ovf_event = adv && in_valid && (in_sat || (do_butterfly && (sum_sat || diff_sat)));
  assign ovf_seq   = in_seq;

  // Delay line: the input half of a group goes in, its differences follow
  assign line_push = adv && (do_fill || do_butterfly);
  assign line_pop = adv && (do_butterfly || do_drain);
  assign line_data = do_butterfly ? {diff_im, diff_re} : {W_OUT'(x_im), W_OUT'(x_re)};

  if (DELAY >= 128) begin : g_ram_line
    // Long lines on a one-port RAM, two samples a word
    /* verilator lint_off UNUSEDSIGNAL */  // a pop always finds the head, see the checker
    logic nonempty;
    /* verilator lint_on UNUSEDSIGNAL */

    swr_ifft_dline #(
        .DEPTH(DELAY),
        .WIDTH(LINE_W)
    ) u_line (
        .clk       (clk),
        .rst_n     (rst_n),
        .clear     (clear),
        .push      (line_push),
        .push_data (line_data),
        .pop       (line_pop),
        .head_valid(line_ready),
        .head_data (line_head),
        .nonempty  (nonempty)
    );
  end else if (DELAY >= 16) begin : g_file_line
    // Lines of 16 to 64 samples in a register file. The read runs one step
    // ahead at the entry after any pop, so the head is always on the read
    // port. An entry is popped at least DELAY steps after it was written.
    // A read of the entry being written returns unknown data, which the read
    // of the next step replaces well before the pop.
    logic [K-1:0] write_addr;
    logic [K-1:0] read_addr;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        write_addr <= '0;
        read_addr  <= '0;
      end else begin
        if (line_push) begin
          write_addr <= write_addr + 1'b1;
        end
        if (line_pop) begin
          read_addr <= read_addr + 1'b1;
        end
      end
    end

    swr_ram_1r1w #(
        .DEPTH(DELAY),
        .WIDTH(LINE_W),
        .MACRO(1'b1)
    ) u_line (
        .clk  (clk),
        .re   (adv),
        .raddr(read_addr + K'(line_pop)),
        .rdata(line_head),
        .we   (line_push),
        .waddr(write_addr),
        .wdata(line_data)
    );

    assign line_ready = 1'b1;
  end else if (DELAY >= 4) begin : g_ring_line
    // Lines of 4 and 8 samples in flops, written in turn and read through one
    // multiplexer. A full line is pushed only in the step that pops its head.
    logic [LINE_W-1:0] slot[DELAY];
    logic [K-1:0] write_addr;
    logic [K-1:0] read_addr;

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        write_addr <= '0;
        read_addr  <= '0;
      end else begin
        if (line_push) begin
          write_addr <= write_addr + 1'b1;
        end
        if (line_pop) begin
          read_addr <= read_addr + 1'b1;
        end
      end
    end

    // Store the pushed sample
    always_ff @(posedge clk) begin
      if (line_push) begin
        slot[write_addr] <= line_data;
      end
    end

    assign line_head  = slot[read_addr];
    assign line_ready = 1'b1;
  end else begin : g_shift_line
    // Short lines shift towards the head on a pop, and a push lands behind
    // the last entry
    localparam int unsigned LEVEL_W = $clog2(DELAY + 1);

    logic [LINE_W-1:0] slot[DELAY];
    logic [LEVEL_W-1:0] level;
    logic [LEVEL_W-1:0] tail;

    assign tail = level - LEVEL_W'(line_pop);

    always_ff @(posedge clk) begin
      if (!rst_n || clear) begin
        level <= '0;
      end else begin
        level <= level + LEVEL_W'(line_push) - LEVEL_W'(line_pop);
      end
    end

    for (genvar i = 0; i < DELAY; i++) begin : g_slot
      logic write_here;
      assign write_here = line_push && (tail == LEVEL_W'(i));

      if (i + 1 < DELAY) begin : g_shift
        always_ff @(posedge clk) begin
          if (write_here) begin
            slot[i] <= line_data;
          end else if (line_pop) begin
            slot[i] <= slot[i+1];
          end
        end
      end else begin : g_end
        always_ff @(posedge clk) begin
          if (write_here) begin
            slot[i] <= line_data;
          end
        end
      end
    end

    assign line_head  = slot[0];
    assign line_ready = (level != '0);
  end

endmodule
