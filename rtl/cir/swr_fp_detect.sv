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
  localparam int unsigned DELAY_W = IDX_W + 2;
  localparam int unsigned BLOCK_W = $clog2(BLK_MAX_ENTRIES);
  localparam int unsigned THRESH_W = PWR_W + 4;
  localparam int unsigned LOG_W = 8;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SNR_OFFSET = 32;
  localparam int unsigned LOCAL_SPAN = 16;

  // Sequential multiplier widths, two multiplier bits per step
  localparam int unsigned MULT_A_W = PWR_W + 1;
  localparam int unsigned MULT_B_W = 16;
  localparam int unsigned MULT_P_W = MULT_A_W + MULT_B_W + 2;
  localparam int unsigned MULT_STEPS = MULT_B_W / 2;
  localparam int unsigned MULT_COUNT_W = $clog2(MULT_STEPS + 1);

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
  logic signed [DELAY_W-1:0] cross_delay;
  logic signed [DELAY_W-1:0] peak_delay;
  logic [LOG_W-1:0] log_fp;
  logic [LOG_W-1:0] log_noise;
  logic [LOG_W-1:0] log_peak;
  logic [IDX_W-1:0] spacing;
  logic [SNR_W-1:0] snr;
  logic [LOS_W-1:0] los_ratio;

  // Capture the chain summary and settings
  cir_summary_t chain_sum;
  det_cfg_t chain_cfg;
  logic signed [CAL_W-1:0] chain_rx_cal;

  logic take;
  cir_summary_t summary_in;

  assign take = (state == S_IDLE) && rd.sum_valid && !out.valid;
  assign summary_in = rd.sum;

  always_ff @(posedge clk) begin
    if (take) begin
      chain_sum <= summary_in;
      chain_cfg <= cfg;
      chain_rx_cal <= cal.rx_cal[{summary_in.chain, summary_in.bw}];
    end
  end

  // Size the window and the blocks
  logic [IDX_W-1:0] idx_mask;
  logic [POS_W-1:0] size;
  logic [POS_W-1:0] window_len;
  logic [POS_W-1:0] window_last;
  logic [IDX_W-1:0] window_start;
  logic [2:0] block_shift;
  logic [IDX_W-1:0] block_mask;
  logic [POS_W-1:0] block_size;
  logic [POS_W-1:0] window_clamped;

  assign size = POS_W'(1) << chain_sum.log2n;
  assign idx_mask = IDX_W'(size - 1'b1);
  assign window_clamped = (chain_cfg.window == '0) ? POS_W'(1) : POS_W'(chain_cfg.window);
  assign block_shift = 3'(chain_sum.log2n - LOG2N_W'(MIN_LOG2N));
  assign block_size = POS_W'(1) << block_shift;
  assign block_mask = IDX_W'(block_size - 1'b1);

  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE) begin
      window_len <= (window_clamped < size) ? window_clamped : size;
    end
  end

  assign window_last  = window_len - 1'b1;
  assign window_start = (chain_sum.peak_idx - IDX_W'(window_last)) & idx_mask;

  // Multiply two bits per step, most significant first. The three products
  // per chain use this local unit rather than the shared multiplier, so the
  // IFFT is never held while another unit owns it.
  logic mult_start;
  logic signed [MULT_A_W-1:0] mult_a_in;
  logic [MULT_B_W-1:0] mult_b_in;
  logic signed [MULT_A_W+1:0] mult_a1;
  logic signed [MULT_A_W+1:0] mult_a3;
  logic [MULT_B_W-1:0] mult_b;
  logic signed [MULT_P_W-1:0] mult_acc;
  logic [MULT_COUNT_W-1:0] mult_count;
  logic mult_busy;
  logic mult_done;
  logic signed [MULT_A_W+1:0] mult_a1_in;
  logic signed [MULT_A_W+1:0] mult_a3_in;
  logic signed [MULT_A_W+1:0] mult_addend;

  function automatic logic signed [MULT_A_W+1:0] radix4_addend(
      logic [1:0] digit, logic signed [MULT_A_W+1:0] times_one,
      logic signed [MULT_A_W+1:0] times_three);
    unique case (digit)
      2'd0: return '0;
      2'd1: return times_one;
      2'd2: return times_one <<< 1;
      default: return times_three;
    endcase
  endfunction

  assign mult_a1_in = (MULT_A_W + 2)'(mult_a_in);
  assign mult_a3_in = mult_a1_in + (mult_a1_in <<< 1);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_busy  <= 1'b0;
      mult_count <= '0;
    end else if (mult_start) begin
      mult_busy  <= 1'b1;
      mult_count <= MULT_COUNT_W'(MULT_STEPS);
    end else if (mult_busy) begin
      mult_count <= mult_count - 1'b1;
      mult_busy  <= (mult_count != MULT_COUNT_W'(1));
    end
  end

  // Select each addend a cycle before the step that adds it, so the digit
  // decode stays off the accumulator path
  always_ff @(posedge clk) begin
    if (mult_start) begin
      mult_a1 <= mult_a1_in;
      mult_a3 <= mult_a3_in;
      mult_b <= mult_b_in << 2;
      mult_addend <= radix4_addend(mult_b_in[MULT_B_W-1-:2], mult_a1_in, mult_a3_in);
      mult_acc <= '0;
    end else if (mult_busy) begin
      mult_acc <= (mult_acc <<< 2) + MULT_P_W'(mult_addend);
      mult_addend <= radix4_addend(mult_b[MULT_B_W-1-:2], mult_a1, mult_a3);
      mult_b <= mult_b << 2;
    end
  end

  assign mult_done = mult_busy && (mult_count == MULT_COUNT_W'(1));

  // Form the threshold
  logic [THRESH_W-1:0] noise_thresh;
  logic [THRESH_W-1:0] thresh;
  logic mult_started;
  logic signed [MULT_P_W-1:0] mult_result;

  // Flag the product one cycle after the last step
  logic mult_ready;
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_ready <= 1'b0;
    end else begin
      mult_ready <= mult_done;
    end
  end
  assign mult_result = mult_acc;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_started <= 1'b0;
    end else if (mult_start) begin
      mult_started <= 1'b1;
    end else if (mult_ready) begin
      mult_started <= 1'b0;
    end
  end

  always_comb begin
    mult_start = 1'b0;
    mult_a_in  = '0;
    mult_b_in  = '0;
    unique case (state)
      S_MUL_NOISE: begin
        mult_start = !mult_started;
        mult_a_in  = MULT_A_W'(chain_sum.noise_pwr);
        mult_b_in  = chain_cfg.noise_k;
      end
      S_MUL_PEAK: begin
        mult_start = !mult_started;
        mult_a_in  = MULT_A_W'(chain_sum.peak_pwr);
        mult_b_in  = chain_cfg.peak_f;
      end
      S_MUL_TIME: begin
        mult_start = !mult_started;
        mult_a_in  = MULT_A_W'(cross_delay);
        mult_b_in  = sample_period_ps(chain_sum.bw);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE && mult_ready) begin
      noise_thresh <= THRESH_W'(mult_result >>> 12);
    end
    if (state == S_MUL_PEAK && mult_ready) begin
      thresh <= (THRESH_W'(mult_result >>> 16) > noise_thresh) ? THRESH_W'(mult_result >>> 16) : noise_thresh;
    end
  end

  // Walk the window one block segment at a time
  logic [POS_W-1:0] scan_pos;
  logic [IDX_W-1:0] scan_idx;
  logic scan_issue;
  logic [POS_W-1:0] scan_next_pos;
  logic [IDX_W-1:0] scan_next_idx;
  logic [BLOCK_W-1:0] scan_block;
  logic scan_is_last;

  assign scan_next_pos = scan_pos + block_size - POS_W'(scan_idx & block_mask);
  assign scan_next_idx = (scan_idx + IDX_W'(block_size) - (scan_idx & block_mask)) & idx_mask;
  assign scan_is_last = (scan_next_pos >= window_len);
  assign scan_block = BLOCK_W'(scan_idx >> block_shift);

  // Test the block maximum of each segment
  logic segment_valid;
  logic [POS_W-1:0] segment_pos;
  logic [IDX_W-1:0] segment_idx;
  logic [POS_W-1:0] segment_next_pos;
  logic [IDX_W-1:0] segment_next_idx;
  logic segment_last;
  logic segment_hit;

  assign segment_hit = segment_valid && ({4'd0, rd.bmax_rd_data} >= thresh);

  // Read the hit segment word by word
  logic [POS_W-1:0] read_end_pos;
  logic read_end_last;
  logic [POS_W-1:0] resume_pos;
  logic [IDX_W-1:0] resume_idx;
  logic [POS_W-1:0] read_pos;
  logic [IDX_W-1:0] read_idx;
  logic read_issue;
  logic word_valid;
  logic [POS_W-1:0] word_pos;
  logic [IDX_W-1:0] word_idx;
  logic [PWR_W-1:0] word_pwr;
  logic word_cross;

  assign word_pwr   = rd.pwr_rd_data;
  assign word_cross = ({4'd0, word_pwr} >= thresh);

  // Find the crossing and the local peak
  logic found;
  logic [POS_W-1:0] cross_pos;
  logic [IDX_W-1:0] cross_idx;
  logic [POS_W-1:0] candidate_pos;
  logic [PWR_W-1:0] candidate_pwr;
  logic have_path;

  logic search_done;
  logic search_miss;
  logic search_none;
  logic [POS_W-1:0] local_pos;
  logic [PWR_W-1:0] local_pwr;

  always_comb begin
    search_done = 1'b0;
    search_miss = 1'b0;
    search_none = 1'b0;
    local_pos   = candidate_pos;
    local_pwr   = candidate_pwr;
    if (state == S_READ && word_valid) begin
      if (!found) begin
        if (word_cross) begin
          local_pos   = word_pos;
          local_pwr   = word_pwr;
          search_done = (word_pos == window_last);
        end else if (word_pos == read_end_pos) begin
          search_miss = !read_end_last;
          search_none = read_end_last;
        end
      end else if (word_pwr < candidate_pwr) begin
        search_done = 1'b1;
      end else begin
        local_pos = word_pos;
        local_pwr = word_pwr;
        search_done = (word_pos == window_last) || (word_pos == cross_pos + POS_W'(LOCAL_SPAN - 1));
      end
    end
  end

  // Step through the chain
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
    end else begin
      unique case (state)
        S_IDLE: if (take) state <= S_MUL_NOISE;
        S_MUL_NOISE: if (mult_ready) state <= S_MUL_PEAK;
        S_MUL_PEAK: if (mult_ready) state <= S_SETUP;
        S_SETUP: state <= S_SCAN;
        S_SCAN: begin
          if (segment_hit) begin
            state <= S_READ;
          end else if (segment_valid && segment_last) begin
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
        S_SNR: state <= have_path ? S_MUL_TIME : S_COMBINE;
        S_MUL_TIME: if (mult_ready) state <= S_COMBINE;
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
      segment_valid <= 1'b0;
    end else if (state == S_SETUP) begin
      scan_issue <= 1'b1;
      segment_valid <= 1'b0;
    end else if (state == S_READ && search_miss) begin
      scan_issue <= 1'b1;
      segment_valid <= 1'b0;
    end else if (state == S_SCAN && !segment_hit) begin
      segment_valid <= scan_issue;
      if (scan_issue && scan_is_last) begin
        scan_issue <= 1'b0;
      end
    end else begin
      scan_issue <= 1'b0;
      segment_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_SETUP) begin
      scan_pos <= '0;
      scan_idx <= window_start;
    end else if (state == S_READ && search_miss) begin
      scan_pos <= resume_pos;
      scan_idx <= resume_idx;
    end else if (state == S_SCAN && scan_issue) begin
      scan_pos <= scan_next_pos;
      scan_idx <= scan_next_idx;
    end
    if (state == S_SCAN && scan_issue) begin
      segment_pos <= scan_pos;
      segment_idx <= scan_idx;
      segment_next_pos <= scan_next_pos;
      segment_next_idx <= scan_next_idx;
      segment_last <= scan_is_last;
    end
  end

  assign rd.bmax_rd_en   = (state == S_SCAN) && scan_issue;
  assign rd.bmax_rd_addr = scan_block;

  // Issue power reads from the hit segment onward
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_issue <= 1'b0;
      word_valid <= 1'b0;
    end else if (state == S_SCAN && segment_hit) begin
      read_issue <= 1'b1;
      word_valid <= 1'b0;
    end else if (state == S_READ && !(search_done || search_miss || search_none)) begin
      word_valid <= read_issue;
      if (read_issue && read_pos == window_last) begin
        read_issue <= 1'b0;
      end
    end else begin
      read_issue <= 1'b0;
      word_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (state == S_SCAN && segment_hit) begin
      read_pos <= segment_pos;
      read_idx <= segment_idx;
      read_end_pos <= segment_last ? window_last : segment_next_pos - 1'b1;
      read_end_last <= segment_last;
      resume_pos <= segment_next_pos;
      resume_idx <= segment_next_idx;
    end else if (state == S_READ && read_issue) begin
      read_pos <= read_pos + 1'b1;
      read_idx <= (read_idx + 1'b1) & idx_mask;
    end
    if (state == S_READ && read_issue) begin
      word_pos <= read_pos;
      word_idx <= read_idx;
    end
  end

  assign rd.pwr_rd_en   = (state == S_READ) && read_issue;
  assign rd.pwr_rd_addr = read_idx;

  // Track the crossing and the local peak
  always_ff @(posedge clk) begin
    if (!rst_n || abort || take) begin
      found <= 1'b0;
      have_path <= 1'b0;
    end else if (state == S_READ && word_valid) begin
      if (!found && word_cross) begin
        found <= 1'b1;
        cross_pos <= word_pos;
        cross_idx <= word_idx;
      end
      have_path <= search_done;
      candidate_pos <= local_pos;
      candidate_pwr <= local_pwr;
    end
  end

  // Take log2 with a three-bit mantissa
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

  assign wrap_sum = {1'b0, cross_idx} + {1'b0, chain_cfg.precursor};

  always_ff @(posedge clk) begin
    if (state == S_LOG) begin
      wrapped <= (wrap_sum >= (IDX_W + 1)'(size));
      cross_delay <= (wrap_sum >= (IDX_W + 1)'(size)) ?
          DELAY_W'(cross_idx) - DELAY_W'(size) : DELAY_W'(cross_idx);
      peak_delay <= ((wrap_sum >= (IDX_W + 1)'(size)) ?
          DELAY_W'(cross_idx) - DELAY_W'(size) : DELAY_W'(cross_idx)) +
          DELAY_W'(candidate_pos - cross_pos);
      log_fp <= log8(candidate_pwr);
      log_noise <= log8(chain_sum.noise_pwr);
      log_peak <= log8(chain_sum.peak_pwr);
      spacing <= IDX_W'(window_last - candidate_pos);
    end
  end

  // Clamp the SNR at zero
  logic [LOG_W:0] snr_sum;
  assign snr_sum = {1'b0, log_fp} + (LOG_W + 1)'(SNR_OFFSET);

  always_ff @(posedge clk) begin
    if (state == S_SNR) begin
      snr <= (snr_sum < {1'b0, log_noise}) ? '0 : SNR_W'(snr_sum - {1'b0, log_noise});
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

  assign credible = have_path && !chain_sum.sat && !chain_sum.ovf && (snr >= chain_cfg.min_snr);

  always_ff @(posedge clk) begin
    if (state == S_MUL_TIME && mult_ready) begin
      cal_time <= TIME_W'(mult_result) - TIME_W'(chain_rx_cal);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      best_valid <= 1'b0;
      any_sat <= 1'b0;
      any_ovf <= 1'b0;
    end else if (state == S_COMBINE) begin
      any_sat <= any_sat || chain_sum.sat;
      any_ovf <= any_ovf || chain_sum.ovf;
      if (credible && (!best_valid || cal_time < best_time)) begin
        best_valid <= 1'b1;
      end
    end else if (out.valid && out.ready) begin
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
      best.chain <= chain_sum.chain;
      best.cross_idx <= cross_delay;
      best.peak_idx <= peak_delay;
      best.fp_pwr <= candidate_pwr;
      best.snr <= snr;
      best.los_ratio <= los_ratio;
      best.los_spacing <= spacing;
      best.bexp <= chain_sum.bexp;
      best.flags.wrapped <= wrapped;
    end
  end

  // Offer the result after the last chain
  always_comb begin
    result = best_valid ? best : '0;
    result.tag = chain_sum.tag;
    result.bw = chain_sum.bw;
    result.log2n = chain_sum.log2n;
    result.credible = best_valid;
    result.flags.no_credible = !best_valid;
    result.flags.sat = any_sat;
    result.flags.ovf = any_ovf;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid <= 1'b0;
    end else if (state == S_RELEASE && chain_sum.last_chain) begin
      out_valid <= 1'b1;
    end else if (out.ready) begin
      out_valid <= 1'b0;
    end
  end

  // Hold the result in the best-chain registers, which no chain can change
  // until the result is accepted
  assign out.data = result;

  assign out.valid = out_valid;
  assign rd.release_chain = (state == S_RELEASE);

endmodule
