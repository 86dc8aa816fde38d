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
  localparam int unsigned SEQ_W = 3;
  localparam int unsigned MAX_BLOCKS = 1 << SEQ_W;
  localparam int unsigned COUNT_W = SEQ_W + 1;
  localparam int unsigned WMAX = width_after(0);
  localparam int unsigned EVENTS = 2 * LOG2N_MAX + 1;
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
    logic [POS_W-1:0] pos;
    logic [L_W-1:0] l;
    logic [SEQ_W-1:0] seq;
  } link_t;

  typedef struct packed {
    blk_info_t  info;
    logic [1:0] shift;
  } block_t;

  typedef struct packed {
    logic signed [CIR_W-1:0] re;
    logic signed [CIR_W-1:0] im;
    logic [IDX_W-1:0] idx;
    logic last;
    blk_info_t info;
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
  link_t head_link;

  // Stage chain
  link_t chain[LOG2N_MAX+1];
  logic [EVENTS-1:0] ovf_event;
  logic [SEQ_W-1:0] ovf_seq[EVENTS];
  logic [MAX_BLOCKS-1:0] ovf_flags;

  // Block information queue
  block_t block_in;
  block_t block_head;
  logic block_push;
  logic block_pop;
  /* verilator lint_off UNUSEDSIGNAL */  // queue status is checked by the bound checker
  logic block_valid;
  logic block_ready;
  logic [$clog2(MAX_BLOCKS + 1)-1:0] block_level;
  logic out_room;
  /* verilator lint_on UNUSEDSIGNAL */

  // Output side
  logic norm_in_last;
  logic norm_valid;
  logic signed [CIR_W-1:0] norm_re;
  logic signed [CIR_W-1:0] norm_im;
  logic [POS_W-1:0] norm_idx;
  logic norm_last;
  logic [SEQ_W-1:0] norm_seq;
  logic norm_sat;
  blk_info_t norm_info;
  beat_t beat_in;
  beat_t beat_out;
  logic out_fifo_valid;
  logic out_fifo_ready;
  logic out_push;
  logic [$clog2(OUT_DEPTH + 1)-1:0] out_level;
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
    end else begin
      blocks_inside <= blocks_inside + COUNT_W'(take && first_beat) - COUNT_W'(leave_last);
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
    block_in = '{info: in.info, shift: peak_shift};
    block_in.info.bexp = peak_bexp;
    block_in.info.ovf = 1'b0;
    block_in.info.log2n = beat_l;
  end

  assign block_push = take && last_beat;

  swr_fifo #(
      .WIDTH($bits(block_t)),
      .DEPTH(MAX_BLOCKS)
  ) u_blocks (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (block_push),
      .in_ready (block_ready),
      .in_data  (block_in),
      .out_valid(block_valid),
      .out_ready(block_pop),
      .out_data (block_head),
      .level    (block_level)
  );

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
      head_link <= '{
          valid: 1'b1,
          re: WMAX'(in.re),
          im: WMAX'(in.im),
          pos: in_count,
          l: beat_l,
          seq: beat_seq
      };
    end
  end

  always_comb begin
    chain[LOG2N_MAX] = head_link;
    chain[LOG2N_MAX].valid = head_valid;
  end

  // Butterfly stages from the longest delay down, with a rotator after every even stage from 2
  for (genvar k = LOG2N_MAX - 1; k >= 0; k--) begin : g_stage
    link_t stage_out;

    swr_ifft_stage #(
        .LOG2N_MAX(LOG2N_MAX),
        .K        (k),
        .W_IN     ((k == LOG2N_MAX - 1) ? TONE_W : width_after(k + 1)),
        .W_OUT    (width_after(k)),
        .HALVE    (halves(k)),
        .WMAX     (WMAX),
        .SEQ_W    (SEQ_W)
    ) u_stage (
        .clk      (clk),
        .rst_n    (rst_n),
        .clear    (abort),
        .adv      (adv),
        .in_valid (chain[k+1].valid),
        .in_re    (chain[k+1].re),
        .in_im    (chain[k+1].im),
        .in_pos   (chain[k+1].pos),
        .in_l     (chain[k+1].l),
        .in_seq   (chain[k+1].seq),
        .out_valid(stage_out.valid),
        .out_re   (stage_out.re),
        .out_im   (stage_out.im),
        .out_pos  (stage_out.pos),
        .out_l    (stage_out.l),
        .out_seq  (stage_out.seq),
        .ovf_event(ovf_event[2*k]),
        .ovf_seq  (ovf_seq[2*k])
    );

    if ((k % 2 == 0) && (k >= 2)) begin : g_twiddle
      swr_ifft_twiddle #(
          .LOG2N_MAX(LOG2N_MAX),
          .K        (k),
          .W        (width_after(k)),
          .WMAX     (WMAX),
          .SEQ_W    (SEQ_W)
      ) u_twiddle (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (abort),
          .adv      (adv),
          .in_valid (stage_out.valid),
          .in_re    (stage_out.re),
          .in_im    (stage_out.im),
          .in_pos   (stage_out.pos),
          .in_l     (stage_out.l),
          .in_seq   (stage_out.seq),
          .out_valid(chain[k].valid),
          .out_re   (chain[k].re),
          .out_im   (chain[k].im),
          .out_pos  (chain[k].pos),
          .out_l    (chain[k].l),
          .out_seq  (chain[k].seq),
          .ovf_event(ovf_event[2*k+1]),
          .ovf_seq  (ovf_seq[2*k+1])
      );
    end else begin : g_direct
      assign chain[k] = stage_out;
      assign ovf_event[2*k+1] = 1'b0;
      assign ovf_seq[2*k+1] = '0;
    end
  end

  // Normalize, reverse the index and attach the block information
  swr_ifft_norm #(
      .LOG2N_MAX(LOG2N_MAX),
      .W_IN     (WMAX),
      .W_OUT    (CIR_W),
      .SEQ_W    (SEQ_W)
  ) u_norm (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (abort),
      .adv      (adv),
      .in_valid (chain[0].valid),
      .in_re    (chain[0].re),
      .in_im    (chain[0].im),
      .in_pos   (chain[0].pos),
      .in_l     (chain[0].l),
      .in_seq   (chain[0].seq),
      .shift    (block_head.shift),
      .in_last  (norm_in_last),
      .out_valid(norm_valid),
      .out_re   (norm_re),
      .out_im   (norm_im),
      .out_idx  (norm_idx),
      .out_last (norm_last),
      .out_seq  (norm_seq),
      .out_sat  (norm_sat),
      .ovf_event(ovf_event[EVENTS-1]),
      .ovf_seq  (ovf_seq[EVENTS-1])
  );

  assign block_pop = adv && norm_in_last;

  always_ff @(posedge clk) begin
    if (adv && chain[0].valid) begin
      norm_info <= block_head.info;
    end
  end

  // Keep a sticky overflow flag per block in flight
  always_ff @(posedge clk) begin
    if (take && first_beat) begin
      ovf_flags[next_seq] <= 1'b0;
    end
    for (int source = 0; source < EVENTS; source++) begin
      if (ovf_event[source]) begin
        ovf_flags[ovf_seq[source]] <= 1'b1;
      end
    end
  end

  always_comb begin
    beat_in = '{
        re: norm_re,
        im: norm_im,
        idx: IDX_W'(norm_idx),
        last: norm_last,
        info: norm_info
    };
    beat_in.info.ovf = ovf_flags[norm_seq] || norm_sat;
  end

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
  assign out_push = adv && norm_valid;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      adv <= 1'b1;
    end else begin
      adv <= (32'(out_level) + 32'(out_push) - 32'(out_fifo_valid && out_fifo_ready)) < OUT_DEPTH;
    end
  end

  assign out_fifo_ready = out.ready && !abort;
  assign out.valid = out_fifo_valid && !abort;
  assign out.re = beat_out.re;
  assign out.im = beat_out.im;
  assign out.idx = beat_out.idx;
  assign out.last = beat_out.last;
  assign out.info = beat_out.info;

endmodule
