// CIR power store

module swr_cir_power
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               abort,
    input cir_cfg_t           cfg,
          swr_cplx_if.dst     in,
          swr_cir_rd_if.store rd,
          swr_fine_if.store   fine
);

  localparam int unsigned HALF_W = CIR_W / 2;
  localparam int unsigned PART_W = 2 * HALF_W + 1;
  localparam int unsigned SUM_W = 2 * CIR_W;
  localparam int unsigned PWR_SHIFT = 11;
  localparam int unsigned NOISE_SUM_W = PWR_W + MAX_LOG2N;
  localparam int unsigned NOISE_HIGH_W = NOISE_SUM_W - PWR_W;
  localparam int unsigned BLOCK_W = $clog2(BLK_MAX_ENTRIES);
  localparam int unsigned SUPER_ENTRIES = 8;
  localparam int unsigned SUPER_W = $clog2(SUPER_ENTRIES);
  localparam int unsigned BLOCK_SHIFT_W = 3;
  localparam logic [PWR_W-1:0] PWR_MAX = '1;
  localparam int unsigned BANK_AW = IDX_W - 1;
  localparam int unsigned FINE_HALF_W = CIR_W;

  typedef enum logic [1:0] {
    S_FILL,
    S_DRAIN,
    S_FINISH,
    S_HOLD
  } state_e;

  state_e                         state;
  logic                           ready_q;
  logic                           take;
  logic                           first_beat;
  logic                           chain_open;
  logic                           release_chain;
  logic                           clear_chain;
  logic                           sum_valid;
  cir_summary_t                   summary;

  // Summary fields
  tag_t                           chain_tag;
  bw_e                            chain_bw;
  chain_t                         chain_id;
  logic                           chain_last;
  logic         [    LOG2N_W-1:0] chain_log2n;
  logic         [     BEXP_W-1:0] chain_bexp;
  logic                           sat_any;
  logic                           ovf_any;
  logic         [      PWR_W-1:0] peak_pwr;
  logic         [      IDX_W-1:0] peak_idx;
  logic         [      PWR_W-1:0] noise_pwr_q;

  // Chain settings, captured with the first beat
  logic         [      IDX_W-1:0] tail_start_q;
  logic         [    LOG2N_W-1:0] tail_log2_q;
  logic         [      IDX_W-1:0] idx_mask;
  logic         [BLOCK_SHIFT_W-1:0] block_shift;

  // Stage 1: accepted beat
  logic                           s1_valid;
  logic signed  [      CIR_W-1:0] s1_re;
  logic signed  [      CIR_W-1:0] s1_im;
  logic         [      IDX_W-1:0] s1_idx;
  logic                           s1_last;

  // Stage 2: partial squares
  logic                           s2_valid;
  logic         [     PART_W-1:0] s2_high;
  logic         [     PART_W-1:0] s2_cross;
  logic         [     PART_W-1:0] s2_low;
  logic         [      IDX_W-1:0] s2_idx;
  logic                           s2_last;

  // Stage 3: rounded power
  logic                           s3_valid;
  logic         [      PWR_W-1:0] s3_pwr;
  logic         [      IDX_W-1:0] s3_idx;
  logic                           s3_last;
  logic                           s3_in_tail;

  assign take = in.valid && ready_q;
  assign in.ready = ready_q;
  assign first_beat = take && !chain_open && !abort;
  assign release_chain = rd.release_chain && sum_valid;
  assign clear_chain = abort || release_chain;

  // Sequence the chain
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_FILL;
      ready_q <= 1'b0;
      chain_open <= 1'b0;
    end else if (abort) begin
      state <= S_FILL;
      ready_q <= 1'b1;
      chain_open <= 1'b0;
    end else begin
      unique case (state)
        S_FILL: begin
          ready_q <= !(take && in.last);
          if (take) begin
            chain_open <= !in.last;
          end
          if (take && in.last) begin
            state <= S_DRAIN;
          end
        end
        S_DRAIN: begin
          if (s3_valid && s3_last) begin
            state <= S_FINISH;
          end
        end
        S_FINISH: begin
          state <= S_HOLD;
        end
        S_HOLD: begin
          if (release_chain) begin
            state   <= S_FILL;
            ready_q <= 1'b1;
          end
        end
        default: state <= S_FILL;
      endcase
    end
  end

  // Capture the chain's side information and tail window with the first beat
  always_ff @(posedge clk) begin
    if (first_beat) begin
      tail_start_q <= cfg.tail_start;
      tail_log2_q <= (cfg.tail_log2len < in.info.log2n) ? cfg.tail_log2len : in.info.log2n;
      chain_tag <= in.info.tag;
      chain_bw <= in.info.bw;
      chain_id <= in.info.chain;
      chain_last <= in.info.last_chain;
      chain_log2n <= in.info.log2n;
      chain_bexp <= in.info.bexp;
    end
  end

  // Collect the saturation flags of every beat
  always_ff @(posedge clk) begin
    if (take) begin
      sat_any <= in.info.sat || (chain_open && sat_any);
      ovf_any <= in.info.ovf || (chain_open && ovf_any);
    end
  end

  assign idx_mask = IDX_W'((1 << chain_log2n) - 1);
  assign block_shift = BLOCK_SHIFT_W'(chain_log2n - LOG2N_W'(MIN_LOG2N));

  // Register the beat
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      s1_valid <= take;
      s2_valid <= s1_valid;
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    s1_re   <= in.re;
    s1_im   <= in.im;
    s1_idx  <= in.idx;
    s1_last <= in.last;
  end

  // Split each magnitude into halves so that no stage holds a full square
  logic [CIR_W-1:0] s1_mag_re;
  logic [CIR_W-1:0] s1_mag_im;
  logic [HALF_W-1:0] re_high;
  logic [HALF_W-1:0] re_low;
  logic [HALF_W-1:0] im_high;
  logic [HALF_W-1:0] im_low;

  assign s1_mag_re = s1_re[CIR_W-1] ? CIR_W'(-s1_re) : CIR_W'(s1_re);
  assign s1_mag_im = s1_im[CIR_W-1] ? CIR_W'(-s1_im) : CIR_W'(s1_im);
  assign re_high = s1_mag_re[CIR_W-1-:HALF_W];
  assign re_low = s1_mag_re[HALF_W-1:0];
  assign im_high = s1_mag_im[CIR_W-1-:HALF_W];
  assign im_low = s1_mag_im[HALF_W-1:0];

  always_ff @(posedge clk) begin
    s2_high <= PART_W'(re_high * re_high) + PART_W'(im_high * im_high);
    s2_cross <= PART_W'(re_high * re_low) + PART_W'(im_high * im_low);
    s2_low <= PART_W'(re_low * re_low) + PART_W'(im_low * im_low);
    s2_idx <= s1_idx;
    s2_last <= s1_last;
  end

  // Round and saturate the power
  logic [SUM_W-1:0] s2_sum;
  logic [PWR_W-1:0] s2_pwr;
  logic [IDX_W-1:0] s2_tail_offset;

  assign s2_sum = (SUM_W'(s2_high) << (2 * HALF_W)) + (SUM_W'(s2_cross) << (HALF_W + 1)) +
      SUM_W'(s2_low) + SUM_W'(1 << (PWR_SHIFT - 1));
  assign s2_pwr = s2_sum[SUM_W-1] ? PWR_MAX : s2_sum[PWR_SHIFT+:PWR_W];
  assign s2_tail_offset = (s2_idx - tail_start_q) & idx_mask;

  always_ff @(posedge clk) begin
    s3_pwr <= s2_pwr;
    s3_idx <= s2_idx;
    s3_last <= s2_last;
    s3_in_tail <= (s2_tail_offset >> tail_log2_q) == '0;
  end

  // Track the peak
  always_ff @(posedge clk) begin
    if (first_beat) begin
      peak_pwr <= '0;
      peak_idx <= '1;
    end else if (s3_valid && (s3_pwr > peak_pwr || (s3_pwr == peak_pwr && s3_idx < peak_idx))) begin
      peak_pwr <= s3_pwr;
      peak_idx <= s3_idx;
    end
  end

  // Sum the tail window with the carry taken one cycle later
  logic [     PWR_W-1:0] noise_low;
  logic                  noise_carry;
  logic [NOISE_HIGH_W-1:0] noise_high;
  logic [NOISE_SUM_W-1:0] noise_sum;

  always_ff @(posedge clk) begin
    if (first_beat) begin
      noise_low   <= '0;
      noise_carry <= 1'b0;
      noise_high  <= '0;
    end else begin
      noise_high  <= noise_high + NOISE_HIGH_W'(noise_carry);
      noise_carry <= 1'b0;
      if (s3_valid && s3_in_tail) begin
        {noise_carry, noise_low} <= {1'b0, noise_low} + {1'b0, s3_pwr};
      end
    end
  end

  assign noise_sum = {noise_high + NOISE_HIGH_W'(noise_carry), noise_low};

  // Form the noise mean
  logic [NOISE_SUM_W+NOISE_FRAC_W-1:0] noise_scaled;
  logic [PWR_W-1:0] noise_pwr;

  assign noise_scaled = {noise_sum, NOISE_FRAC_W'(0)} >> tail_log2_q;
  assign noise_pwr = (noise_scaled > (NOISE_SUM_W + NOISE_FRAC_W)'(PWR_MAX)) ?
      PWR_MAX : noise_scaled[PWR_W-1:0];

  // Publish the summary
  always_ff @(posedge clk) begin
    if (!rst_n || clear_chain) begin
      sum_valid <= 1'b0;
    end else if (state == S_FINISH) begin
      sum_valid <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_FINISH) begin
      noise_pwr_q <= noise_pwr;
    end
  end

  always_comb begin
    summary.tag = chain_tag;
    summary.bw = chain_bw;
    summary.chain = chain_id;
    summary.last_chain = chain_last;
    summary.log2n = chain_log2n;
    summary.bexp = chain_bexp;
    summary.sat = sat_any;
    summary.ovf = ovf_any;
    summary.peak_pwr = peak_pwr;
    summary.peak_idx = peak_idx;
    summary.noise_pwr = noise_pwr_q;
  end

  assign rd.sum_valid = sum_valid;
  assign rd.sum = summary;

  // Update the super-block maxima
  logic [SUPER_ENTRIES-1:0][PWR_W-1:0] super_max;
  logic [BLOCK_W-1:0] s2_block;
  logic [BLOCK_W-1:0] s3_block;
  logic [SUPER_W-1:0] s3_super;

  assign s2_block = BLOCK_W'(s2_idx >> block_shift);
  assign s3_block = BLOCK_W'(s3_idx >> block_shift);
  assign s3_super = s3_block[BLOCK_W-1-:SUPER_W];

  always_ff @(posedge clk) begin
    for (int entry = 0; entry < SUPER_ENTRIES; entry++) begin
      if (first_beat) begin
        super_max[entry] <= '0;
      end else if (s3_valid && s3_super == SUPER_W'(entry) && s3_pwr > super_max[entry]) begin
        super_max[entry] <= s3_pwr;
      end
    end
  end

  assign rd.super_max = super_max;

  // Update the block maxima, read at stage 2 and written at stage 3. A valid
  // bit per entry stands in for clearing the table at every chain start, and
  // the word written in the previous cycle bypasses a read of the same entry.
  logic [BLK_MAX_ENTRIES-1:0] block_valid;
  logic [PWR_W-1:0] bmax_rdata;
  logic [PWR_W-1:0] block_prior;
  logic [PWR_W-1:0] block_new;
  logic [PWR_W-1:0] block_last;
  logic block_bypass;

  always_ff @(posedge clk) begin
    if (!rst_n || first_beat) begin
      block_valid <= '0;
    end else if (s3_valid) begin
      block_valid[s3_block] <= 1'b1;
    end
  end

  assign block_prior = block_bypass ? block_last : bmax_rdata;
  assign block_new = (!block_valid[s3_block] || s3_pwr > block_prior) ? s3_pwr : block_prior;

  always_ff @(posedge clk) begin
    block_bypass <= s2_valid && s3_valid && (s2_block == s3_block);
    block_last   <= block_new;
  end

  swr_ram_1r1w #(
      .DEPTH(BLK_MAX_ENTRIES),
      .WIDTH(PWR_W),
      .MACRO(1'b1)
  ) u_block_max (
      .clk  (clk),
      .re   (s2_valid || rd.bmax_rd_en),
      .raddr(sum_valid ? rd.bmax_rd_addr : s2_block),
      .rdata(bmax_rdata),
      .we   (s3_valid),
      .waddr(s3_block),
      .wdata(block_new)
  );

  assign rd.bmax_rd_data = bmax_rdata;

  // Share the power RAM between the power writes, the detector and the fine port.
  // The RAM is two banks by the index's low bit, so the fine port can reach one
  // half of its word in each bank in the same cycle.
  logic [1:0] bank_en;
  logic [1:0] bank_we;
  logic [1:0][BANK_AW-1:0] bank_addr;
  logic [1:0][PWR_W-1:0] bank_wdata;
  logic [1:0][PWR_W-1:0] bank_rdata;
  logic pwr_read;
  logic pwr_bank_q;

  assign pwr_read = rd.pwr_rd_en && sum_valid;

  always_comb begin
    for (int bank = 0; bank < 2; bank++) begin
      bank_en[bank] = 1'b0;
      bank_we[bank] = 1'b0;
      bank_addr[bank] = BANK_AW'(fine.addr);
      bank_wdata[bank] = PWR_W'(fine.wdata[bank*FINE_HALF_W+:FINE_HALF_W]);
      if (s3_valid) begin
        bank_en[bank] = s3_idx[0] == 1'(bank);
        bank_we[bank] = 1'b1;
        bank_addr[bank] = s3_idx[IDX_W-1:1];
        bank_wdata[bank] = s3_pwr;
      end else if (pwr_read) begin
        bank_en[bank] = rd.pwr_rd_addr[0] == 1'(bank);
        bank_addr[bank] = rd.pwr_rd_addr[IDX_W-1:1];
      end else if (fine.en) begin
        bank_en[bank] = 1'b1;
        bank_we[bank] = fine.we;
      end
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    swr_ram_sp #(
        .DEPTH(1 << BANK_AW),
        .WIDTH(PWR_W)
    ) u_pwr_ram (
        .clk  (clk),
        .en   (bank_en[bank]),
        .we   (bank_we[bank]),
        .addr (bank_addr[bank]),
        .wdata(bank_wdata[bank]),
        .rdata(bank_rdata[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (pwr_read) begin
      pwr_bank_q <= rd.pwr_rd_addr[0];
    end
  end

  assign rd.pwr_rd_data = bank_rdata[pwr_bank_q];
  assign fine.rdata = {bank_rdata[1][FINE_HALF_W-1:0], bank_rdata[0][FINE_HALF_W-1:0]};

endmodule
