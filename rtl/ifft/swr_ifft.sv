// IFFT, radix-2^2 single-path delay feedback

module swr_ifft
  import swr_pkg::*;
#(
    parameter int unsigned LOG2N_MAX = swr_pkg::MAX_LOG2N
) (
    input  logic           clk,
    input  logic           rst_n,
    /* verilator lint_off SYMRSVDWORD */  // port name shared by every unit of the path
    input  logic           abort,
    /* verilator lint_on SYMRSVDWORD */
           swr_cplx_if.dst in,
           swr_cplx_if.src out,
    output logic           busy
);

  // Stage scaling: the longest three stages and every odd stage halve
  function automatic bit halves(int unsigned k);
    return (k % 2 == 1) || (k + 3 >= LOG2N_MAX);
  endfunction

  function automatic int unsigned width_after(int unsigned k);
    int unsigned width = TONE_W;
    for (int unsigned stage = k; stage < LOG2N_MAX; stage++) begin
      if (!halves(stage)) begin
        width++;
      end
    end
    return width;
  endfunction

  // Right shift of the stages a block of 2^l points uses, first-stage bit included
  function automatic int unsigned stage_shift(int unsigned l);
    int unsigned total = 1;
    for (int unsigned stage = 0; stage < l; stage++) begin
      if (halves(stage)) begin
        total++;
      end
    end
    return total;
  endfunction

  localparam int unsigned POS_W = LOG2N_MAX;
  localparam int unsigned L_W = LOG2N_W;
  localparam int unsigned MAX_BLOCKS = 4;
  localparam int unsigned SEQ_W = $clog2(MAX_BLOCKS);
  localparam int unsigned COUNT_W = SEQ_W + 1;
  localparam int unsigned WMAX = width_after(0);
  localparam int unsigned EVENTS = LOG2N_MAX + 1;
  localparam int unsigned NUM_BOUNDS = 16;
  localparam int unsigned OUT_DEPTH = 2;

  // Smallest peak that needs exponent -j: floor(2^(16.5 - j)) + 1, padded to 16
  typedef logic [16:0] bound_t;
  localparam bound_t PEAK_BOUND[NUM_BOUNDS] = '{
      17'd92682,
      17'd46341,
      17'd23171,
      17'd11586,
      17'd5793,
      17'd2897,
      17'd1449,
      17'd725,
      17'd363,
      17'd182,
      17'd91,
      17'd46,
      17'd23,
      17'h1ffff,
      17'h1ffff,
      17'h1ffff
  };

  typedef struct packed {
    logic valid;
    logic signed [WMAX-1:0] re;
    logic signed [WMAX-1:0] im;
    logic sat;
  } link_t;

  // The three-multiplier rotators take re + im from their stage
  function automatic bit sums_out(int unsigned k);
    return (k % 2 == 0) && (k >= 4);
  endfunction

  typedef struct packed {
    logic signed [CIR_W-1:0] re;
    logic signed [CIR_W-1:0] im;
    logic [IDX_W-1:0] idx;
    logic last;
    logic ovf;
  } beat_t;

  // Pipeline step enable
  logic adv;

  // Input side
  logic take;
  logic first_beat;
  logic last_beat;
  logic entry_ok;
  logic [L_W-1:0] beat_l;
  logic [SEQ_W-1:0] beat_seq;
  logic [POS_W-1:0] in_count;
  logic [L_W-1:0] block_l;
  logic [L_W-1:0] last_l;
  logic [SEQ_W-1:0] block_seq;
  logic [SEQ_W-1:0] next_seq;
  logic [COUNT_W-1:0] blocks_inside;
  logic [1:0] peak_shift;
  logic [BEXP_W-1:0] peak_bexp;
  logic head_valid;
  logic signed [TONE_W-1:0] head_re;
  logic signed [TONE_W-1:0] head_im;

  // Block tables, one entry per block inside
  logic [MAX_BLOCKS-1:0][L_W-1:0] sizes;
  logic [MAX_BLOCKS-1:0][L_W-1:0] sizes_next;
  logic [MAX_BLOCKS-1:0][1:0] shifts;
  blk_info_t infos[MAX_BLOCKS];
  blk_info_t block_info;

  // Stage chain
  link_t chain[LOG2N_MAX+1];
  logic [EVENTS-1:0] ovf_event;
  logic [SEQ_W-1:0] ovf_seq[EVENTS];
  logic [EVENTS-1:0] ovf_event_q;
  logic [SEQ_W-1:0] ovf_seq_q[EVENTS];
  logic [MAX_BLOCKS-1:0] ovf_flags;

  // Output side
  logic signed [CIR_W-1:0] norm_re;
  logic signed [CIR_W-1:0] norm_im;
  logic [POS_W-1:0] norm_idx;
  logic norm_last;
  logic [SEQ_W-1:0] norm_seq;
  logic norm_sat;
  beat_t beat_in;
  beat_t beat_out;
  logic out_fifo_valid;
  logic out_fifo_ready;
  logic out_push;
  /* verilator lint_off UNUSEDSIGNAL */  // queue room is checked by the bound checker
  logic out_room;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [$clog2(OUT_DEPTH + 1)-1:0] out_level;
  logic [SEQ_W-1:0] out_seq;
  logic leave_last;

  // The beat count gives the position and the block end; the checker compares idx and last with it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_beat_fields;
  assign unused_beat_fields = ^{in.idx, in.last};
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept a beat when the step moves; a smaller block waits until the pipeline is empty
  assign first_beat = (in_count == '0);
  assign beat_l = first_beat ? in.info.log2n : block_l;
  assign beat_seq = first_beat ? next_seq : block_seq;
  assign last_beat = (in_count == POS_W'((1 << beat_l) - 1));
  assign entry_ok = !first_beat || ((blocks_inside != COUNT_W'(MAX_BLOCKS)) &&
      ((blocks_inside == '0) || (in.info.log2n >= last_l)));
  assign in.ready = rst_n && !abort && adv && entry_ok;
  assign take = in.valid && in.ready;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      in_count <= '0;
      last_l   <= '0;
      next_seq <= '0;
    end else if (take) begin
      in_count <= last_beat ? '0 : in_count + 1'b1;
      if (first_beat) begin
        last_l   <= in.info.log2n;
        next_seq <= next_seq + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (take && first_beat) begin
      block_l   <= in.info.log2n;
      block_seq <= next_seq;
    end
  end

  // Count blocks from their first beat in to their last beat out
  assign leave_last = out.valid && out.ready && out.last;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      blocks_inside <= '0;
      out_seq <= '0;
    end else begin
      blocks_inside <= blocks_inside + COUNT_W'(take && first_beat) - COUNT_W'(leave_last);
      if (leave_last) begin
        out_seq <= out_seq + 1'b1;
      end
    end
  end

  assign busy = (blocks_inside != '0);

  // Choose the output shift from the peak on the last beat
  always_comb begin
    int base;
    int gain;
    base = int'(stage_shift(32'(beat_l)));
    gain = 0;
    for (int extra = 1; extra <= 3; extra++) begin
      int bound_index;
      logic [3:0] bound_slot;
      bound_index = int'(beat_l) + 1 - base - extra;
      bound_slot  = 4'($unsigned(bound_index));
      if (bound_index >= 0 && bound_index < NUM_BOUNDS && 17'(in.info.peak) >= PEAK_BOUND[bound_slot]) begin
        gain = extra;
      end
    end
    peak_shift = 2'(gain);
    peak_bexp  = BEXP_W'(base + gain);
  end

  always_comb begin
    block_info = in.info;
    block_info.bexp = peak_bexp;
    block_info.ovf = 1'b0;
    block_info.log2n = beat_l;
  end

  // Keep the size from the first beat and the rest of the information from
  // the last, where the peak is valid
  always_comb begin
    sizes_next = sizes;
    if (take && first_beat) begin
      sizes_next[next_seq] = in.info.log2n;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sizes <= '0;
    end else begin
      sizes <= sizes_next;
    end
  end

  always_ff @(posedge clk) begin
    if (take && last_beat) begin
      infos[beat_seq]  <= block_info;
      shifts[beat_seq] <= peak_shift;
    end
  end

  // Input register
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      head_valid <= 1'b0;
    end else if (adv) begin
      head_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (adv) begin
      head_re <= in.re;
      head_im <= in.im;
    end
  end

  always_comb begin
    chain[LOG2N_MAX] = '{valid: head_valid, re: WMAX'(head_re), im: WMAX'(head_im), sat: 1'b0};
  end

  // Butterfly stages from the longest delay down, with a rotator after every even stage from 2.
  // The rotator after stage 2 turns by sixteenths only and multiplies by constants.
  for (genvar k = LOG2N_MAX - 1; k >= 0; k--) begin : g_stage
    logic stage_valid;
    logic signed [WMAX-1:0] stage_re;
    logic signed [WMAX-1:0] stage_im;
    logic [WMAX+1:0] stage_sum;
    logic [POS_W-1:0] next_form_pos;
    logic [L_W-1:0] next_form_l;

    swr_ifft_stage #(
        .LOG2N_MAX (LOG2N_MAX),
        .K         (k),
        .W_IN      ((k == LOG2N_MAX - 1) ? TONE_W : width_after(k + 1)),
        .W_OUT     (width_after(k)),
        .HALVE     (halves(k)),
        .WMAX      (WMAX),
        .MAX_BLOCKS(MAX_BLOCKS),
        .SUM_OUT   (sums_out(k))
    ) u_stage (
        .clk          (clk),
        .rst_n        (rst_n),
        .clear        (abort),
        .adv          (adv),
        .sizes_next   (sizes_next),
        .in_valid     (chain[k+1].valid),
        .in_re        (chain[k+1].re),
        .in_im        (chain[k+1].im),
        .in_sat       (chain[k+1].sat),
        .out_valid    (stage_valid),
        .out_re       (stage_re),
        .out_im       (stage_im),
        .out_sum      (stage_sum),
        .next_form_pos(next_form_pos),
        .next_form_l  (next_form_l),
        .ovf_event    (ovf_event[k]),
        .ovf_seq      (ovf_seq[k])
    );

    if (k == 2) begin : g_twiddle_const
      /* verilator lint_off UNUSEDSIGNAL */  // the stage drives no sum here
      logic [WMAX+1:0] unused_sum;
      assign unused_sum = stage_sum;
      /* verilator lint_on UNUSEDSIGNAL */

      swr_ifft_twiddle_const #(
          .LOG2N_MAX(LOG2N_MAX),
          .K        (k),
          .W        (width_after(k)),
          .WMAX     (WMAX)
      ) u_twiddle (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (abort),
          .adv          (adv),
          .next_form_pos(next_form_pos),
          .next_form_l  (next_form_l),
          .in_valid     (stage_valid),
          .in_re        (stage_re),
          .in_im        (stage_im),
          .out_valid    (chain[k].valid),
          .out_re       (chain[k].re),
          .out_im       (chain[k].im),
          .out_sat      (chain[k].sat)
      );
    end else if (sums_out(k)) begin : g_twiddle
      swr_ifft_twiddle #(
          .LOG2N_MAX(LOG2N_MAX),
          .K        (k),
          .W        (width_after(k)),
          .WMAX     (WMAX)
      ) u_twiddle (
          .clk          (clk),
          .rst_n        (rst_n),
          .clear        (abort),
          .adv          (adv),
          .next_form_pos(next_form_pos),
          .next_form_l  (next_form_l),
          .in_valid     (stage_valid),
          .in_re        (stage_re),
          .in_im        (stage_im),
          .in_sum       (stage_sum),
          .out_valid    (chain[k].valid),
          .out_re       (chain[k].re),
          .out_im       (chain[k].im),
          .out_sat      (chain[k].sat)
      );
    end else begin : g_direct
      /* verilator lint_off UNUSEDSIGNAL */  // only a rotator reads the formed position
      logic [POS_W+L_W+WMAX+1:0] unused_form;
      assign unused_form = {next_form_pos, next_form_l, stage_sum};
      /* verilator lint_on UNUSEDSIGNAL */
      assign chain[k] = '{valid: stage_valid, re: stage_re, im: stage_im, sat: 1'b0};
    end
  end

  // Normalize and reverse the index
  swr_ifft_norm #(
      .LOG2N_MAX (LOG2N_MAX),
      .W_IN      (WMAX),
      .W_OUT     (CIR_W),
      .MAX_BLOCKS(MAX_BLOCKS)
  ) u_norm (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear   (abort),
      .adv     (adv),
      .sizes   (sizes),
      .shifts  (shifts),
      .in_valid(chain[0].valid),
      .in_re   (chain[0].re),
      .in_im   (chain[0].im),
      .out_re  (norm_re),
      .out_im  (norm_im),
      .out_idx (norm_idx),
      .out_last(norm_last),
      .out_seq (norm_seq),
      .out_sat (norm_sat)
  );

  assign ovf_event[EVENTS-1] = adv && norm_sat;
  assign ovf_seq[EVENTS-1] = norm_seq;

  // Keep a sticky overflow flag per block inside. The events are registered
  // first for timing. An event of the stages lands before the block's last
  // beat reaches the normalizer, and the normalizer's own events of this and
  // the last beat are added to the beat directly.
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      ovf_event_q <= '0;
    end else begin
      ovf_event_q <= ovf_event;
    end
  end

  always_ff @(posedge clk) begin
    ovf_seq_q <= ovf_seq;
  end

  always_ff @(posedge clk) begin
    if (take && first_beat) begin
      ovf_flags[next_seq] <= 1'b0;
    end
    for (int source = 0; source < EVENTS; source++) begin
      if (ovf_event_q[source]) begin
        ovf_flags[ovf_seq_q[source]] <= 1'b1;
      end
    end
  end

  assign beat_in = '{
      re: norm_re,
      im: norm_im,
      idx: IDX_W'(norm_idx),
      last: norm_last,
      ovf: ovf_flags[norm_seq] || norm_sat ||
          (ovf_event_q[EVENTS-1] && ovf_seq_q[EVENTS-1] == norm_seq)
  };

  // Output queue; the pipeline steps only while it is sure of room
  swr_fifo #(
      .WIDTH($bits(beat_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (out_push),
      .in_ready (out_room),
      .in_data  (beat_in),
      .out_valid(out_fifo_valid),
      .out_ready(out_fifo_ready),
      .out_data (beat_out),
      .level    (out_level)
  );

  // Register the step enable so that its large fan-out starts at a flop. It is
  // high when the queue keeps a free entry after this cycle's push and pop.
  assign out_push = adv && chain[0].valid;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      adv <= 1'b1;
    end else begin
      adv <= (32'(out_level) + 32'(out_push) - 32'(out_fifo_valid && out_fifo_ready)) < OUT_DEPTH;
    end
  end

  // Attach the block information at the output
  assign out_fifo_ready = out.ready && !abort;
  assign out.valid = out_fifo_valid && !abort;
  assign out.re = beat_out.re;
  assign out.im = beat_out.im;
  assign out.idx = beat_out.idx;
  assign out.last = beat_out.last;

  always_comb begin
    out.info = infos[out_seq];
    out.info.ovf = beat_out.ovf;
  end

endmodule
