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

  localparam int unsigned SQ_W = 2 * CIR_W - 1;
  localparam int unsigned SUM_W = SQ_W + 1;
  localparam int unsigned PWR_SHIFT = 11;
  localparam int unsigned NOISE_FRAC_W = 4;
  localparam int unsigned NOISE_SUM_W = PWR_W + MAX_LOG2N;
  localparam int unsigned BLOCK_W = $clog2(BLK_MAX_ENTRIES);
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

  typedef struct packed {
    tag_t tag;
    bw_e bw;
    logic [LOG2N_W-1:0] log2n;
    chain_t chain;
    logic last_chain;
    logic sat;
    logic ovf;
    logic [BEXP_W-1:0] bexp;
  } beat_info_t;

  state_e                         state;
  logic                           ready_q;
  logic                           take;
  logic                           chain_open;
  logic                           release_chain;

  // Chain settings, captured with the first beat
  logic         [      IDX_W-1:0] tail_start_q;
  logic         [    LOG2N_W-1:0] tail_log2len_q;

  // Stage 1: accepted beat
  logic                           s1_valid;
  logic signed  [      CIR_W-1:0] s1_re;
  logic signed  [      CIR_W-1:0] s1_im;
  logic         [      IDX_W-1:0] s1_idx;
  logic                           s1_last;
  beat_info_t                     s1_info;

  // Stage 2: squares
  logic                           s2_valid;
  logic         [       SQ_W-1:0] s2_sq_re;
  logic         [       SQ_W-1:0] s2_sq_im;
  logic         [      IDX_W-1:0] s2_idx;
  logic                           s2_last;
  beat_info_t                     s2_info;
  logic                           s2_in_tail;
  logic         [    BLOCK_W-1:0] s2_block;

  // Stage 3: rounded power
  logic                           s3_valid;
  logic         [      PWR_W-1:0] s3_pwr;
  logic         [      IDX_W-1:0] s3_idx;
  logic                           s3_last;
  beat_info_t                     s3_info;
  logic                           s3_in_tail;
  logic         [    BLOCK_W-1:0] s3_block;

  // Chain accumulators
  logic         [      PWR_W-1:0] peak_pwr;
  logic         [      IDX_W-1:0] peak_idx;
  logic         [NOISE_SUM_W-1:0] noise_sum;
  logic                           sat_any;
  logic                           ovf_any;
  logic         [      PWR_W-1:0] block_max      [BLK_MAX_ENTRIES];

  logic                           sum_valid;
  cir_summary_t                   summary;
  logic         [      PWR_W-1:0] bmax_rd_data;
  logic                           clear_chain;

  assign take = in.valid && ready_q;
  assign in.ready = ready_q;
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

  // Capture the tail window with the first beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tail_start_q   <= '0;
      tail_log2len_q <= '0;
    end else if (take && !chain_open) begin
      tail_start_q   <= cfg.tail_start;
      tail_log2len_q <= cfg.tail_log2len;
    end
  end

  // Register the beat
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s1_valid <= 1'b0;
    end else begin
      s1_valid <= take;
    end
  end

  always_ff @(posedge clk) begin
    if (take) begin
      s1_re <= in.re;
      s1_im <= in.im;
      s1_idx <= in.idx;
      s1_last <= in.last;
      s1_info.tag <= in.info.tag;
      s1_info.bw <= in.info.bw;
      s1_info.log2n <= in.info.log2n;
      s1_info.chain <= in.info.chain;
      s1_info.last_chain <= in.info.last_chain;
      s1_info.sat <= in.info.sat;
      s1_info.ovf <= in.info.ovf;
      s1_info.bexp <= in.info.bexp;
    end
  end

  // Locate the sample in the tail window and the block table
  logic [IDX_W-1:0] s1_mask;
  logic [IDX_W-1:0] s1_tail_offset;
  logic [LOG2N_W-1:0] s1_tail_log2;
  logic [BLOCK_SHIFT_W-1:0] s1_block_shift;

  assign s1_mask = IDX_W'((1 << s1_info.log2n) - 1);
  assign s1_tail_offset = (s1_idx - tail_start_q) & s1_mask;
  assign s1_tail_log2 = (tail_log2len_q < s1_info.log2n) ? tail_log2len_q : s1_info.log2n;
  assign s1_block_shift = BLOCK_SHIFT_W'(s1_info.log2n - LOG2N_W'(MIN_LOG2N));

  // Square both parts
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s2_valid <= 1'b0;
    end else begin
      s2_valid <= s1_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s1_valid) begin
      s2_sq_re <= SQ_W'(s1_re * s1_re);
      s2_sq_im <= SQ_W'(s1_im * s1_im);
      s2_idx <= s1_idx;
      s2_last <= s1_last;
      s2_info <= s1_info;
      s2_in_tail <= (s1_tail_offset >> s1_tail_log2) == '0;
      s2_block <= BLOCK_W'(s1_idx >> s1_block_shift);
    end
  end

  // Round and saturate the power
  logic [SUM_W-1:0] s2_sum;
  logic [PWR_W-1:0] s2_pwr;

  assign s2_sum = SUM_W'(s2_sq_re) + SUM_W'(s2_sq_im) + SUM_W'(1 << (PWR_SHIFT - 1));
  assign s2_pwr = s2_sum[SUM_W-1] ? PWR_MAX : s2_sum[PWR_SHIFT+:PWR_W];

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      s3_valid <= 1'b0;
    end else begin
      s3_valid <= s2_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_valid) begin
      s3_pwr <= s2_pwr;
      s3_idx <= s2_idx;
      s3_last <= s2_last;
      s3_info <= s2_info;
      s3_in_tail <= s2_in_tail;
      s3_block <= s2_block;
    end
  end

  // Update peak, noise sum and flags
  always_ff @(posedge clk) begin
    if (!rst_n || clear_chain) begin
      peak_pwr  <= '0;
      peak_idx  <= '1;
      noise_sum <= '0;
      sat_any   <= 1'b0;
      ovf_any   <= 1'b0;
    end else if (s3_valid) begin
      if (s3_pwr > peak_pwr || (s3_pwr == peak_pwr && s3_idx < peak_idx)) begin
        peak_pwr <= s3_pwr;
        peak_idx <= s3_idx;
      end
      if (s3_in_tail) begin
        noise_sum <= noise_sum + NOISE_SUM_W'(s3_pwr);
      end
      sat_any <= sat_any || s3_info.sat;
      ovf_any <= ovf_any || s3_info.ovf;
    end
  end

  // Share one table read between the update and the detector. A valid bit
  // per entry stands in for clearing 1,536 flops at every chain start.
  logic [BLK_MAX_ENTRIES-1:0] block_valid;
  logic [BLOCK_W-1:0] table_addr;
  logic [PWR_W-1:0] table_word;

  assign table_addr = sum_valid ? rd.bmax_rd_addr : s3_block;
  assign table_word = block_valid[table_addr] ? block_max[table_addr] : '0;

  // Update the block maxima
  always_ff @(posedge clk) begin
    if (!rst_n || clear_chain) begin
      block_valid <= '0;
    end else if (s3_valid) begin
      block_valid[s3_block] <= 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (s3_valid && (!block_valid[s3_block] || s3_pwr > table_word)) begin
      block_max[s3_block] <= s3_pwr;
    end
  end

  // Form the noise mean
  logic [LOG2N_W-1:0] noise_log2;
  logic [NOISE_SUM_W+NOISE_FRAC_W-1:0] noise_scaled;
  logic [PWR_W-1:0] noise_pwr;

  assign noise_log2 = (tail_log2len_q < summary.log2n) ? tail_log2len_q : summary.log2n;
  assign noise_scaled = {noise_sum, NOISE_FRAC_W'(0)} >> noise_log2;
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
    if (s3_valid && s3_last) begin
      summary.tag <= s3_info.tag;
      summary.bw <= s3_info.bw;
      summary.chain <= s3_info.chain;
      summary.last_chain <= s3_info.last_chain;
      summary.log2n <= s3_info.log2n;
      summary.bexp <= s3_info.bexp;
    end
    if (state == S_FINISH) begin
      summary.sat <= sat_any;
      summary.ovf <= ovf_any;
      summary.peak_pwr <= peak_pwr;
      summary.peak_idx <= peak_idx;
      summary.noise_pwr <= noise_pwr;
    end
  end

  assign rd.sum_valid = sum_valid;
  assign rd.sum = summary;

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

  // Read the block maxima
  always_ff @(posedge clk) begin
    if (rd.bmax_rd_en) begin
      bmax_rd_data <= table_word;
    end
  end

  assign rd.bmax_rd_data = bmax_rd_data;

endmodule
