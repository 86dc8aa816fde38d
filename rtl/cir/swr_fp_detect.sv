// First-path detector

module swr_fp_detect
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                abort,
    input det_cfg_t            cfg,
    /* verilator lint_off UNUSEDSIGNAL */  // only the RX half is used
    input cal_cfg_t            cal,
    /* verilator lint_on UNUSEDSIGNAL */
          swr_cir_rd_if.reader rd,
          swr_vr_if.src        out
);

  localparam int unsigned POS_W = IDX_W + 1;
  localparam int unsigned DLY_W = IDX_W + 2;
  localparam int unsigned BLK_W = $clog2(BLK_MAX_ENTRIES);
  localparam int unsigned THR_W = PWR_W + 4;
  localparam int unsigned LOG_W = 8;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SNR_OFFSET = 32;
  localparam int unsigned LP_SPAN = 16;

  // Sequential multiplier widths, two multiplier bits per step
  localparam int unsigned MUL_A_W = PWR_W + 1;
  localparam int unsigned MUL_B_W = 16;
  localparam int unsigned MUL_P_W = MUL_A_W + MUL_B_W + 2;
  localparam int unsigned MUL_STEPS = MUL_B_W / 2;
  localparam int unsigned MUL_CNT_W = $clog2(MUL_STEPS + 1);

  typedef enum logic [3:0] {
    S_IDLE,
    S_MUL_NOISE,
    S_MUL_PEAK,
    S_SETUP,
    S_SCAN,
    S_READ,
    S_LOG,
    S_SNR,
    S_MUL_TIME,
    S_COMBINE,
    S_RELEASE
  } state_e;

  state_e state;

  logic [IDX_W:0] wrap_sum;
  logic wrapped;
  logic signed [DLY_W-1:0] cross_dly;
  logic signed [DLY_W-1:0] peak_dly;
  logic [LOG_W-1:0] log_fp;
  logic [LOG_W-1:0] log_noise;
  logic [LOG_W-1:0] log_peak;
  logic [IDX_W-1:0] spacing;
  logic [SNR_W-1:0] snr;
  logic [LOS_W-1:0] los_ratio;

  // Chain captured from the summary
  cir_summary_t sum_q;
  det_cfg_t cfg_q;
  logic signed [CAL_W-1:0] rx_cal_q;

  logic take;
  cir_summary_t summary_in;

  assign take = (state == S_IDLE) && rd.sum_valid && !out.valid;
  assign summary_in = rd.sum;

  always_ff @(posedge clk) begin
    if (take) begin
      sum_q <= summary_in;
      cfg_q <= cfg;
      rx_cal_q <= cal.rx_cal[{summary_in.chain, summary_in.bw}];
    end
  end

  // Chain geometry
  logic [IDX_W-1:0] idx_mask;
  logic [POS_W-1:0] size;
  logic [POS_W-1:0] win_len;
  logic [POS_W-1:0] win_last;
  logic [IDX_W-1:0] win_start;
  logic [2:0] blk_shift;
  logic [IDX_W-1:0] blk_mask;
  logic [POS_W-1:0] blk_size;
  logic [POS_W-1:0] window_clamped;

  assign size = POS_W'(1) << sum_q.log2n;
  assign idx_mask = IDX_W'(size - 1'b1);
  assign window_clamped = (cfg_q.window == '0) ? POS_W'(1) : POS_W'(cfg_q.window);
  assign blk_shift = 3'(sum_q.log2n - LOG2N_W'(MIN_LOG2N));
  assign blk_size = POS_W'(1) << blk_shift;
  assign blk_mask = IDX_W'(blk_size - 1'b1);

  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE) begin
      win_len <= (window_clamped < size) ? window_clamped : size;
    end
  end

  assign win_last  = win_len - 1'b1;
  assign win_start = (sum_q.peak_idx - IDX_W'(win_last)) & idx_mask;

  // Multiplier, most significant pair of bits first
  logic mul_start;
  logic signed [MUL_A_W-1:0] mul_a_in;
  logic [MUL_B_W-1:0] mul_b_in;
  logic signed [MUL_A_W+1:0] mul_a1;
  logic signed [MUL_A_W+1:0] mul_a3;
  logic [MUL_B_W-1:0] mul_b;
  logic signed [MUL_P_W-1:0] mul_acc;
  logic [MUL_CNT_W-1:0] mul_count;
  logic mul_busy;
  logic mul_done;
  logic signed [MUL_A_W+1:0] mul_addend;

  always_comb begin
    unique case (mul_b[MUL_B_W-1-:2])
      2'd0: mul_addend = '0;
      2'd1: mul_addend = mul_a1;
      2'd2: mul_addend = mul_a1 <<< 1;
      default: mul_addend = mul_a3;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mul_busy  <= 1'b0;
      mul_count <= '0;
    end else if (mul_start) begin
      mul_busy  <= 1'b1;
      mul_count <= MUL_CNT_W'(MUL_STEPS);
    end else if (mul_busy) begin
      mul_count <= mul_count - 1'b1;
      mul_busy  <= (mul_count != MUL_CNT_W'(1));
    end
  end

  always_ff @(posedge clk) begin
    if (mul_start) begin
      mul_a1  <= (MUL_A_W + 2)'(mul_a_in);
      mul_a3  <= (MUL_A_W + 2)'(mul_a_in) + ((MUL_A_W + 2)'(mul_a_in) <<< 1);
      mul_b   <= mul_b_in;
      mul_acc <= '0;
    end else if (mul_busy) begin
      mul_acc <= (mul_acc <<< 2) + MUL_P_W'(mul_addend);
      mul_b   <= mul_b << 2;
    end
  end

  assign mul_done = mul_busy && (mul_count == MUL_CNT_W'(1));

  // Thresholds
  logic [THR_W-1:0] thr_noise;
  logic [THR_W-1:0] thresh;
  logic mul_started;
  logic signed [MUL_P_W-1:0] mul_result;

  // Result is valid the cycle after the last step
  logic mul_ready;
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mul_ready <= 1'b0;
    end else begin
      mul_ready <= mul_done;
    end
  end
  assign mul_result = mul_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mul_started <= 1'b0;
    end else if (mul_start) begin
      mul_started <= 1'b1;
    end else if (mul_ready) begin
      mul_started <= 1'b0;
    end
  end

  always_comb begin
    mul_start = 1'b0;
    mul_a_in  = '0;
    mul_b_in  = '0;
    unique case (state)
      S_MUL_NOISE: begin
        mul_start = !mul_started;
        mul_a_in  = MUL_A_W'(sum_q.noise_pwr);
        mul_b_in  = cfg_q.noise_k;
      end
      S_MUL_PEAK: begin
        mul_start = !mul_started;
        mul_a_in  = MUL_A_W'(sum_q.peak_pwr);
        mul_b_in  = cfg_q.peak_f;
      end
      S_MUL_TIME: begin
        mul_start = !mul_started;
        mul_a_in  = MUL_A_W'(cross_dly);
        mul_b_in  = sample_period_ps(sum_q.bw);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE && mul_ready) begin
      thr_noise <= THR_W'(mul_result >>> 12);
    end
    if (state == S_MUL_PEAK && mul_ready) begin
      thresh <= (THR_W'(mul_result >>> 16) > thr_noise) ? THR_W'(mul_result >>> 16) : thr_noise;
    end
  end

  // Block scan and power read pointers
  logic [POS_W-1:0] scan_pos;
  logic [IDX_W-1:0] scan_idx;
  logic scan_issue;
  logic [POS_W-1:0] scan_next_pos;
  logic [IDX_W-1:0] scan_next_idx;
  logic [BLK_W-1:0] scan_blk;
  logic scan_is_last;

  assign scan_next_pos = scan_pos + blk_size - POS_W'(scan_idx & blk_mask);
  assign scan_next_idx = (scan_idx + IDX_W'(blk_size) - (scan_idx & blk_mask)) & idx_mask;
  assign scan_is_last = (scan_next_pos >= win_len);
  assign scan_blk = BLK_W'(scan_idx >> blk_shift);

  // Segment in flight on the block-maximum read
  logic seg_valid;
  logic [POS_W-1:0] seg_pos;
  logic [IDX_W-1:0] seg_idx;
  logic [POS_W-1:0] seg_next_pos;
  logic [IDX_W-1:0] seg_next_idx;
  logic seg_last;
  logic seg_hit;

  assign seg_hit = seg_valid && ({4'd0, rd.bmax_rd_data} >= thresh);

  // Segment being read from the power RAM
  logic [POS_W-1:0] read_end_pos;
  logic read_end_last;
  logic [POS_W-1:0] resume_pos;
  logic [IDX_W-1:0] resume_idx;
  logic [POS_W-1:0] rp_pos;
  logic [IDX_W-1:0] rp_idx;
  logic rp_issue;
  logic word_valid;
  logic [POS_W-1:0] word_pos;
  logic [IDX_W-1:0] word_idx;
  logic [PWR_W-1:0] word_pwr;
  logic word_cross;

  assign word_pwr   = rd.pwr_rd_data;
  assign word_cross = ({4'd0, word_pwr} >= thresh);

  // Crossing and local peak
  logic found;
  logic [POS_W-1:0] cross_pos;
  logic [IDX_W-1:0] cross_idx;
  logic [POS_W-1:0] cand_pos;
  logic [PWR_W-1:0] cand_pwr;
  logic have_fp;

  logic search_done;
  logic search_miss;
  logic search_none;
  logic [POS_W-1:0] lp_pos;
  logic [PWR_W-1:0] lp_pwr;

  always_comb begin
    search_done = 1'b0;
    search_miss = 1'b0;
    search_none = 1'b0;
    lp_pos = cand_pos;
    lp_pwr = cand_pwr;
    if (state == S_READ && word_valid) begin
      if (!found) begin
        if (word_cross) begin
          lp_pos = word_pos;
          lp_pwr = word_pwr;
          search_done = (word_pos == win_last);
        end else if (word_pos == read_end_pos) begin
          search_miss = !read_end_last;
          search_none = read_end_last;
        end
      end else if (word_pwr < cand_pwr) begin
        search_done = 1'b1;
      end else begin
        lp_pos = word_pos;
        lp_pwr = word_pwr;
        search_done = (word_pos == win_last) || (word_pos == cross_pos + POS_W'(LP_SPAN - 1));
      end
    end
  end

  // Main sequence
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
    end else begin
      unique case (state)
        S_IDLE: if (take) state <= S_MUL_NOISE;
        S_MUL_NOISE: if (mul_ready) state <= S_MUL_PEAK;
        S_MUL_PEAK: if (mul_ready) state <= S_SETUP;
        S_SETUP: state <= S_SCAN;
        S_SCAN: begin
          if (seg_hit) begin
            state <= S_READ;
          end else if (seg_valid && seg_last) begin
            state <= S_LOG;
          end
        end
        S_READ: begin
          if (search_done || search_none) begin
            state <= S_LOG;
          end else if (search_miss) begin
            state <= S_SCAN;
          end
        end
        S_LOG: state <= S_SNR;
        S_SNR: state <= have_fp ? S_MUL_TIME : S_COMBINE;
        S_MUL_TIME: if (mul_ready) state <= S_COMBINE;
        S_COMBINE: state <= S_RELEASE;
        S_RELEASE: state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  // Issue block-maximum reads, one segment per cycle
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      scan_issue <= 1'b0;
      seg_valid  <= 1'b0;
    end else if (state == S_SETUP) begin
      scan_issue <= 1'b1;
      seg_valid  <= 1'b0;
    end else if (state == S_READ && search_miss) begin
      scan_issue <= 1'b1;
      seg_valid  <= 1'b0;
    end else if (state == S_SCAN && !seg_hit) begin
      seg_valid <= scan_issue;
      if (scan_issue && scan_is_last) begin
        scan_issue <= 1'b0;
      end
    end else begin
      scan_issue <= 1'b0;
      seg_valid  <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_SETUP) begin
      scan_pos <= '0;
      scan_idx <= win_start;
    end else if (state == S_READ && search_miss) begin
      scan_pos <= resume_pos;
      scan_idx <= resume_idx;
    end else if (state == S_SCAN && scan_issue) begin
      scan_pos <= scan_next_pos;
      scan_idx <= scan_next_idx;
    end
    if (state == S_SCAN && scan_issue) begin
      seg_pos <= scan_pos;
      seg_idx <= scan_idx;
      seg_next_pos <= scan_next_pos;
      seg_next_idx <= scan_next_idx;
      seg_last <= scan_is_last;
    end
  end

  assign rd.bmax_rd_en   = (state == S_SCAN) && scan_issue;
  assign rd.bmax_rd_addr = scan_blk;

  // Issue power reads from the hit segment onward
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      rp_issue   <= 1'b0;
      word_valid <= 1'b0;
    end else if (state == S_SCAN && seg_hit) begin
      rp_issue   <= 1'b1;
      word_valid <= 1'b0;
    end else if (state == S_READ && !(search_done || search_miss || search_none)) begin
      word_valid <= rp_issue;
      if (rp_issue && rp_pos == win_last) begin
        rp_issue <= 1'b0;
      end
    end else begin
      rp_issue   <= 1'b0;
      word_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_SCAN && seg_hit) begin
      rp_pos <= seg_pos;
      rp_idx <= seg_idx;
      read_end_pos <= seg_last ? win_last : seg_next_pos - 1'b1;
      read_end_last <= seg_last;
      resume_pos <= seg_next_pos;
      resume_idx <= seg_next_idx;
    end else if (state == S_READ && rp_issue) begin
      rp_pos <= rp_pos + 1'b1;
      rp_idx <= (rp_idx + 1'b1) & idx_mask;
    end
    if (state == S_READ && rp_issue) begin
      word_pos <= rp_pos;
      word_idx <= rp_idx;
    end
  end

  assign rd.pwr_rd_en   = (state == S_READ) && rp_issue;
  assign rd.pwr_rd_addr = rp_idx;

  // Track the crossing and the local peak
  always_ff @(posedge clk) begin
    if (!rst_n || abort || take) begin
      found   <= 1'b0;
      have_fp <= 1'b0;
    end else if (state == S_READ && word_valid) begin
      if (!found && word_cross) begin
        found <= 1'b1;
        cross_pos <= word_pos;
        cross_idx <= word_idx;
      end
      have_fp  <= search_done;
      cand_pos <= lp_pos;
      cand_pwr <= lp_pwr;
    end
  end


  // Log form with a three-bit mantissa
  function automatic logic [LOG_W-1:0] log8(logic [PWR_W-1:0] value);
    logic [4:0] msb;
    logic [2:0] mantissa;
    msb = '0;
    for (int bit_index = 0; bit_index < PWR_W; bit_index++) begin
      if (value[bit_index]) begin
        msb = 5'(bit_index);
      end
    end
    mantissa = 3'({value, 3'b000} >> msb);
    return (value == '0) ? '0 : {msb, mantissa};
  endfunction

  assign wrap_sum = {1'b0, cross_idx} + {1'b0, cfg_q.precursor};

  always_ff @(posedge clk) begin
    if (state == S_LOG) begin
      wrapped <= (wrap_sum >= (IDX_W + 1)'(size));
      cross_dly <= (wrap_sum >= (IDX_W + 1)'(size)) ?
          DLY_W'(cross_idx) - DLY_W'(size) : DLY_W'(cross_idx);
      peak_dly <= ((wrap_sum >= (IDX_W + 1)'(size)) ?
          DLY_W'(cross_idx) - DLY_W'(size) : DLY_W'(cross_idx)) +
          DLY_W'(cand_pos - cross_pos);
      log_fp <= log8(cand_pwr);
      log_noise <= log8(sum_q.noise_pwr);
      log_peak <= log8(sum_q.peak_pwr);
      spacing <= IDX_W'(win_last - cand_pos);
    end
  end

  // Clamp the SNR at zero
  logic [LOG_W:0] snr_num;
  assign snr_num = {1'b0, log_fp} + (LOG_W + 1)'(SNR_OFFSET);

  always_ff @(posedge clk) begin
    if (state == S_SNR) begin
      snr <= (snr_num < {1'b0, log_noise}) ? '0 : SNR_W'(snr_num - {1'b0, log_noise});
      los_ratio <= LOS_W'(log_peak - log_fp);
    end
  end

  // Combine chains by calibrated time
  logic credible;
  logic signed [TIME_W-1:0] cal_time;
  logic best_valid;
  logic signed [TIME_W-1:0] best_time;
  logic any_sat;
  logic any_ovf;
  fp_result_t best;
  fp_result_t result;
  logic out_valid;

  assign credible = have_fp && !sum_q.sat && !sum_q.ovf && (snr >= cfg_q.min_snr);

  always_ff @(posedge clk) begin
    if (state == S_MUL_TIME && mul_ready) begin
      cal_time <= TIME_W'(mul_result) - TIME_W'(rx_cal_q);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      best_valid <= 1'b0;
      any_sat <= 1'b0;
      any_ovf <= 1'b0;
    end else if (state == S_COMBINE) begin
      any_sat <= any_sat || sum_q.sat;
      any_ovf <= any_ovf || sum_q.ovf;
      if (credible && (!best_valid || cal_time < best_time)) begin
        best_valid <= 1'b1;
      end
    end else if (state == S_RELEASE && sum_q.last_chain) begin
      best_valid <= 1'b0;
      any_sat <= 1'b0;
      any_ovf <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_COMBINE && credible && (!best_valid || cal_time < best_time)) begin
      best_time <= cal_time;
      best <= '0;
      best.credible <= 1'b1;
      best.chain <= sum_q.chain;
      best.cross_idx <= cross_dly;
      best.peak_idx <= peak_dly;
      best.fp_pwr <= cand_pwr;
      best.snr <= snr;
      best.los_ratio <= los_ratio;
      best.los_spacing <= spacing;
      best.bexp <= sum_q.bexp;
      best.flags.wrapped <= wrapped;
    end
  end

  // Offer the result after the last chain
  always_comb begin
    result = best_valid ? best : '0;
    result.tag = sum_q.tag;
    result.bw = sum_q.bw;
    result.log2n = sum_q.log2n;
    result.credible = best_valid;
    result.flags.no_credible = !best_valid;
    result.flags.sat = any_sat;
    result.flags.ovf = any_ovf;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid <= 1'b0;
    end else if (state == S_RELEASE && sum_q.last_chain) begin
      out_valid <= 1'b1;
    end else if (out.ready) begin
      out_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_RELEASE && sum_q.last_chain) begin
      out.data <= result;
    end
  end

  assign out.valid = out_valid;
  assign rd.release_chain = (state == S_RELEASE);

endmodule
