// First-path detector

module swr_fp_detect
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input logic                abort,
    input det_cfg_t            cfg,
          swr_tbl_rd_if.client cal_rd,
          swr_cir_rd_if.reader rd,
          swr_vr_if.src        out
);

  localparam int unsigned POS_W = IDX_W + 1;
  localparam int unsigned DELAY_W = IDX_W + 2;
  localparam int unsigned BLOCK_W = $clog2(BLK_MAX_ENTRIES);
  localparam int unsigned SUPER_ENTRIES = 8;
  localparam int unsigned SUPER_W = $clog2(SUPER_ENTRIES);
  localparam int unsigned PICK_W = SUPER_W + 1;
  localparam int unsigned PICKS = SUPER_ENTRIES + 1;
  localparam int unsigned EXT_W = BLOCK_W + 1;
  localparam int unsigned SHIFT_W = 3;
  localparam int unsigned THRESH_W = PWR_W + 4;
  localparam int unsigned LOG_W = 8;
  localparam int unsigned TIME_W = 32;
  localparam int unsigned SNR_OFFSET = 8 * NOISE_FRAC_W;
  localparam logic [PWR_W-1:0] FLOOR_MIN = PWR_W'(1) << NOISE_FRAC_W;
  localparam int unsigned LOCAL_SPAN = 16;
  localparam int unsigned DIST_W = $clog2(LOCAL_SPAN);
  localparam int unsigned PREPATH_BLOCKS = 8;
  localparam int unsigned COUNT_W = $clog2(PREPATH_BLOCKS + 1);

  // Booth multiplier widths, two multiplier bits per step
  localparam int unsigned MULT_A_W = PWR_W + 1;
  localparam int unsigned MULT_B_W = 16;
  localparam int unsigned MULT_ACC_W = MULT_A_W + 2;
  localparam int unsigned MULT_LOW_W = MULT_B_W + 2;
  localparam int unsigned MULT_P_W = MULT_ACC_W + MULT_LOW_W;
  localparam int unsigned MULT_STEPS = MULT_LOW_W / 2;
  localparam int unsigned MULT_COUNT_W = $clog2(MULT_STEPS + 1);

  typedef enum logic [3:0] {
    S_IDLE,
    S_MUL_NOISE,
    S_MUL_PEAK,
    S_PICK,
    S_BLOCKS,
    S_READ,
    S_CHECK,
    S_DONE,
    S_MUL_TIME,
    S_COMBINE,
    S_SPREAD
  } state_e;

  state_e state;
  logic take;

  assign take = (state == S_IDLE) && rd.sum_valid && !out.valid;

  // Take the noise floor as at least one power LSB. The power words are rounded to whole
  // LSBs, so a tail of samples mostly under one LSB averages low, down to 0, and a crossing
  // or a pre-path maximum of a few LSBs over such a floor would pass its test.
  logic [PWR_W-1:0] noise_floor;

  assign noise_floor = (rd.sum.noise_pwr < FLOOR_MIN) ? FLOOR_MIN : rd.sum.noise_pwr;

  // Capture the chain's identity, which outlives the early release
  tag_t chain_tag;
  bw_e chain_bw;
  chain_t chain_id;
  logic chain_last;
  logic [LOG2N_W-1:0] chain_log2n;
  logic [BEXP_W-1:0] chain_bexp;
  logic chain_sat;
  logic chain_ovf;

  always_ff @(posedge clk) begin
    if (take) begin
      chain_tag <= rd.sum.tag;
      chain_bw <= rd.sum.bw;
      chain_id <= rd.sum.chain;
      chain_last <= rd.sum.last_chain;
      chain_log2n <= rd.sum.log2n;
      chain_bexp <= rd.sum.bexp;
      chain_sat <= rd.sum.sat;
      chain_ovf <= rd.sum.ovf;
    end
  end

  // Size the window and the blocks
  logic [POS_W-1:0] size;
  logic [IDX_W-1:0] idx_mask;
  logic [SHIFT_W-1:0] block_shift;
  logic [IDX_W-1:0] block_mask;
  logic [POS_W-1:0] window_clamped;
  logic [IDX_W-1:0] window_last;
  logic [IDX_W-1:0] window_start;
  logic [IDX_W-1:0] start_offset;
  logic [BLOCK_W-1:0] head_block;
  logic [SUPER_W-1:0] head_low;
  logic [EXT_W-1:0] block_count;
  logic [PICK_W-1:0] last_slot;

  assign size = POS_W'(1) << chain_log2n;
  assign idx_mask = IDX_W'(size - 1'b1);
  assign block_shift = SHIFT_W'(chain_log2n - LOG2N_W'(MIN_LOG2N));
  assign block_mask = IDX_W'((POS_W'(1) << block_shift) - 1'b1);
  assign window_clamped = (cfg.window == '0) ? POS_W'(1) : POS_W'(cfg.window);
  assign start_offset = window_start & block_mask;
  assign head_low = head_block[SUPER_W-1:0];

  // Settle the window geometry over the threshold products, one step a cycle.
  // The head block is registered too, because the shift by the chain's size
  // ahead of the super-block pick does not fit the pick's cycle.
  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE) begin
      window_last <= IDX_W'(((window_clamped < size) ? window_clamped : size) - 1'b1);
      window_start <= (rd.sum.peak_idx - window_last) & idx_mask;
    end
    if (state == S_MUL_PEAK) begin
      head_block <= BLOCK_W'(window_start >> block_shift);
      block_count <= EXT_W'((POS_W'(start_offset) + POS_W'(window_last)) >> block_shift) + 1'b1;
      last_slot <= PICK_W'((EXT_W'(head_low) + block_count - 1'b1) >> SUPER_W);
    end
  end

  // Multiply by radix-4 Booth digits, least significant first
  logic mult_start;
  logic signed [MULT_A_W-1:0] mult_a_in;
  logic [MULT_B_W-1:0] mult_b_in;
  logic signed [MULT_A_W-1:0] mult_a;
  logic signed [MULT_ACC_W-1:0] mult_acc;
  logic [MULT_LOW_W-1:0] mult_low;
  logic mult_prev;
  logic [MULT_COUNT_W-1:0] mult_count;
  logic mult_busy;
  logic mult_ready;
  logic signed [MULT_P_W-1:0] mult_result;
  logic [2:0] booth_digit;
  logic booth_negate;
  logic signed [MULT_ACC_W-1:0] booth_multiple;
  logic signed [MULT_ACC_W-1:0] booth_sum;

  assign booth_digit = {mult_low[1:0], mult_prev};
  assign booth_negate = booth_digit[2] && (booth_digit != 3'b111);

  always_comb begin
    unique case (booth_digit)
      3'b001, 3'b010, 3'b101, 3'b110: booth_multiple = MULT_ACC_W'(mult_a);
      3'b011, 3'b100: booth_multiple = MULT_ACC_W'(mult_a) <<< 1;
      default: booth_multiple = '0;
    endcase
  end

  assign booth_sum = mult_acc + (booth_negate ? ~booth_multiple : booth_multiple) +
      MULT_ACC_W'(booth_negate);

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_busy  <= 1'b0;
      mult_ready <= 1'b0;
      mult_count <= '0;
    end else begin
      mult_ready <= mult_busy && (mult_count == MULT_COUNT_W'(1));
      if (mult_start) begin
        mult_busy  <= 1'b1;
        mult_count <= MULT_COUNT_W'(MULT_STEPS);
      end else if (mult_busy) begin
        mult_busy  <= (mult_count != MULT_COUNT_W'(1));
        mult_count <= mult_count - 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (mult_start) begin
      mult_a <= mult_a_in;
      mult_acc <= '0;
      mult_low <= MULT_LOW_W'(mult_b_in);
      mult_prev <= 1'b0;
    end else if (mult_busy) begin
      mult_acc <= booth_sum >>> 2;
      mult_low <= {booth_sum[1:0], mult_low[MULT_LOW_W-1:2]};
      mult_prev <= mult_low[1];
    end
  end

  assign mult_result = {mult_acc, mult_low};

  // Start each product as its state begins. The pre-path threshold starts as the peak
  // product ends and runs during the search, so it is not counted as a state's product.
  logic mult_started;
  logic state_start;
  logic prepath_start;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      mult_started <= 1'b0;
    end else if (state_start) begin
      mult_started <= 1'b1;
    end else if (mult_ready) begin
      mult_started <= 1'b0;
    end
  end

  logic signed [DELAY_W-1:0] cross_delay;

  assign prepath_start = (state == S_MUL_PEAK) && mult_ready;
  assign mult_start = state_start || prepath_start;

  always_comb begin
    state_start = 1'b0;
    mult_a_in   = '0;
    mult_b_in   = '0;
    unique case (state)
      S_MUL_NOISE: begin
        state_start = !mult_started;
        mult_a_in   = MULT_A_W'(noise_floor);
        mult_b_in   = cfg.noise_k;
      end
      S_MUL_PEAK: begin
        state_start = !mult_started;
        mult_a_in   = MULT_A_W'(prepath_start ? noise_floor : rd.sum.peak_pwr);
        mult_b_in   = prepath_start ? cfg.prepath_k : cfg.peak_f;
      end
      S_MUL_TIME: begin
        state_start = !mult_started;
        mult_a_in   = MULT_A_W'(cross_delay);
        mult_b_in   = sample_period_ps(chain_bw);
      end
      default: ;
    endcase
  end

  // Form the threshold
  logic [THRESH_W-1:0] thresh;
  logic [THRESH_W-1:0] noise_thresh;
  logic [THRESH_W-1:0] peak_thresh;

  assign noise_thresh = THRESH_W'(mult_result >>> 12);
  assign peak_thresh  = THRESH_W'(mult_result >>> 16);

  // Hold the threshold at 1 or more, so that a sample of power 0 never crosses and a
  // chain of zero power has no first path
  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE && mult_ready) begin
      thresh <= (noise_thresh == '0) ? THRESH_W'(1) : noise_thresh;
    end
    if (state == S_MUL_PEAK && mult_ready && peak_thresh > thresh) begin
      thresh <= peak_thresh;
    end
  end

  // Compare one word with the threshold, either a block maximum or a sample
  logic [PWR_W-1:0] compare_word;
  logic compare_hit;

  assign compare_word = (state == S_BLOCKS) ? rd.bmax_rd_data : rd.pwr_rd_data;
  assign compare_hit = {4'd0, compare_word} >= thresh;

  // Pick the first super-block at or after the cursor that reaches the
  // threshold. Slots count super-blocks from the window's first one, and
  // slot 8 is that super-block again when the window goes round the CIR.
  logic [EXT_W-1:0] cursor;
  logic [SUPER_ENTRIES-1:0] super_hit;
  logic [PICKS-1:0] slot_hit;
  logic [PICK_W-1:0] cursor_slot;
  logic [PICK_W-1:0] pick_slot;
  logic pick_any;
  logic [EXT_W-1:0] pick_cursor;

  assign cursor_slot = PICK_W'((EXT_W'(head_low) + cursor) >> SUPER_W);

  always_comb begin
    for (int entry = 0; entry < SUPER_ENTRIES; entry++) begin
      super_hit[entry] = {4'd0, rd.super_max[entry]} >= thresh;
    end
    for (int index = 0; index < PICKS; index++) begin
      slot_hit[index] = super_hit[SUPER_W'(head_block[BLOCK_W-1-:SUPER_W] + SUPER_W'(index))] &&
          (PICK_W'(index) >= cursor_slot) && (PICK_W'(index) <= last_slot);
    end
    pick_any  = 1'b0;
    pick_slot = '0;
    for (int index = PICKS - 1; index >= 0; index--) begin
      if (slot_hit[index]) begin
        pick_any  = 1'b1;
        pick_slot = PICK_W'(index);
      end
    end
    pick_cursor = (pick_slot == cursor_slot) ? cursor :
        EXT_W'({pick_slot, SUPER_W'(0)}) - EXT_W'(head_low);
  end

  // Read the block maxima of the picked super-block in window order
  logic block_issue;
  logic block_valid;
  logic [EXT_W-1:0] block_ext;
  logic [EXT_W-1:0] cursor_next;
  logic block_more;
  logic block_found;

  assign cursor_next = cursor + 1'b1;
  assign block_more = (SUPER_W'(EXT_W'(head_low) + cursor_next) != '0) &&
      (cursor_next < block_count);
  assign block_found = (state == S_BLOCKS) && block_valid && compare_hit;

  logic prepath_issue;
  logic [BLOCK_W-1:0] prepath_block;

  assign rd.bmax_rd_en = ((state == S_BLOCKS) && block_issue) || prepath_issue;
  assign rd.bmax_rd_addr = prepath_issue ? prepath_block : head_block + BLOCK_W'(cursor);

  // Read the samples of the hit block, then on to the local peak
  logic [EXT_W-1:0] hit_ext;
  logic [POS_W-1:0] hit_first;
  logic [POS_W-1:0] read_pos;
  logic read_issue;
  logic word_valid;
  logic [POS_W-1:0] word_pos;
  logic word_block_end;
  logic [PWR_W-1:0] word_pwr;

  assign hit_first = (block_ext == '0) ? '0 :
      (POS_W'(block_ext) << block_shift) - POS_W'(start_offset);
  assign word_pwr = rd.pwr_rd_data;

  // Find the crossing and the local peak
  logic found;
  logic have_path;
  logic [POS_W-1:0] cross_pos;
  logic [POS_W-1:0] candidate_pos;
  logic [PWR_W-1:0] candidate_pwr;
  logic search_done;
  logic search_miss;
  logic [POS_W-1:0] local_pos;
  logic [PWR_W-1:0] local_pwr;

  always_comb begin
    search_done = 1'b0;
    search_miss = 1'b0;
    local_pos   = candidate_pos;
    local_pwr   = candidate_pwr;
    if (state == S_READ && word_valid) begin
      if (!found) begin
        if (compare_hit) begin
          local_pos   = word_pos;
          local_pwr   = word_pwr;
          search_done = (word_pos == POS_W'(window_last));
        end else if (word_block_end || word_pos == POS_W'(window_last)) begin
          search_miss = 1'b1;
        end
      end else if (word_pwr < candidate_pwr) begin
        search_done = 1'b1;
      end else begin
        local_pos = word_pos;
        local_pwr = word_pwr;
        search_done = (word_pos == POS_W'(window_last)) ||
            (word_pos == cross_pos + POS_W'(LOCAL_SPAN - 1));
      end
    end
  end

  logic prepath_done;

  // Step through the chain
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= S_IDLE;
    end else begin
      unique case (state)
        S_IDLE: if (take) state <= S_MUL_NOISE;
        S_MUL_NOISE: if (mult_ready) state <= S_MUL_PEAK;
        S_MUL_PEAK: if (mult_ready) state <= S_PICK;
        S_PICK: state <= (pick_any && cursor < block_count) ? S_BLOCKS : S_CHECK;
        S_BLOCKS: begin
          if (block_found) begin
            state <= S_READ;
          end else if (block_valid && !block_issue) begin
            state <= S_PICK;
          end
        end
        S_READ: begin
          if (search_done) begin
            state <= S_CHECK;
          end else if (search_miss) begin
            state <= S_PICK;
          end
        end
        S_CHECK: if (prepath_done) state <= S_DONE;
        S_DONE: state <= S_MUL_TIME;
        S_MUL_TIME: if (mult_ready) state <= S_COMBINE;
        S_COMBINE: state <= chain_last ? S_SPREAD : S_IDLE;
        S_SPREAD: state <= S_IDLE;
        default: state <= S_IDLE;
      endcase
    end
  end

  // Move the block cursor
  always_ff @(posedge clk) begin
    if (state == S_MUL_PEAK) begin
      cursor <= '0;
    end else if (state == S_PICK) begin
      cursor <= pick_cursor;
    end else if (state == S_BLOCKS && block_issue) begin
      cursor <= cursor_next;
    end else if (state == S_READ && search_miss) begin
      cursor <= hit_ext + 1'b1;
    end
    if (state == S_BLOCKS && block_issue) begin
      block_ext <= cursor;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      block_issue <= 1'b0;
      block_valid <= 1'b0;
    end else if (state == S_PICK) begin
      block_issue <= 1'b1;
      block_valid <= 1'b0;
    end else if (state == S_BLOCKS && !block_found) begin
      block_issue <= block_issue && block_more;
      block_valid <= block_issue;
    end else begin
      block_issue <= 1'b0;
      block_valid <= 1'b0;
    end
  end

  // Issue power reads from the hit block onward
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      read_issue <= 1'b0;
      word_valid <= 1'b0;
    end else if (block_found) begin
      read_issue <= 1'b1;
      word_valid <= 1'b0;
    end else if (state == S_READ && !(search_done || search_miss)) begin
      word_valid <= read_issue;
      if (read_issue && read_pos == POS_W'(window_last)) begin
        read_issue <= 1'b0;
      end
    end else begin
      read_issue <= 1'b0;
      word_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (block_found) begin
      hit_ext  <= block_ext;
      read_pos <= hit_first;
    end else if (state == S_READ && read_issue) begin
      read_pos <= read_pos + 1'b1;
    end
    if (state == S_READ && read_issue) begin
      word_pos <= read_pos;
      word_block_end <= (rd.pwr_rd_addr & block_mask) == block_mask;
    end
  end

  assign rd.pwr_rd_en   = (state == S_READ) && read_issue;
  assign rd.pwr_rd_addr = (window_start + IDX_W'(read_pos)) & idx_mask;

  // Track the crossing and the local peak
  always_ff @(posedge clk) begin
    if (!rst_n || abort || take) begin
      found <= 1'b0;
      have_path <= 1'b0;
    end else if (state == S_READ && word_valid) begin
      if (!found && compare_hit) begin
        found <= 1'b1;
        cross_pos <= word_pos;
      end
      have_path <= search_done;
      candidate_pos <= local_pos;
      candidate_pwr <= local_pwr;
    end
  end

  logic cross_found;
  assign cross_found = (state == S_READ) && word_valid && !found && compare_hit;

  // Locate the first path in the CIR
  logic [IDX_W-1:0] cross_idx;
  assign cross_idx = (window_start + IDX_W'(cross_pos)) & idx_mask;

  // Check the lead and the pre-path energy of the chain once its crossing is known. The
  // block maxima are read while the search reads the power RAM for the local peak.
  typedef enum logic [1:0] {
    P_IDLE,
    P_BLOCKS,
    P_COUNT,
    P_READ
  } prepath_e;

  prepath_e prepath_state;
  logic prepath_valid;
  logic [COUNT_W-1:0] prepath_left;
  logic [COUNT_W-1:0] reads_left;
  logic [BLOCK_W-1:0] first_block;
  logic [IDX_W:0] reach_sum;
  logic [IDX_W-1:0] guard_cut;
  logic [IDX_W-1:0] reach_cut;
  logic signed [IDX_W+1:0] guard_pos;
  logic signed [IDX_W+1:0] far_pos;
  logic signed [EXT_W-1:0] near_block;
  logic signed [EXT_W-1:0] far_block;
  logic [EXT_W-1:0] span_blocks;
  logic [BLOCK_W-1:0] room_blocks;
  logic [COUNT_W-1:0] prepath_count;
  logic [THRESH_W-1:0] prepath_thresh;
  logic prepath_reading;
  logic prepath_last;
  logic chain_lead;
  logic chain_prepath;

  // Cut the guard and its far end to N - 1 samples before them, so that a span as long
  // as the CIR cannot wrap onto the guard's own block
  assign reach_sum = {1'b0, cfg.prepath_guard} + {1'b0, cfg.prepath_span};
  assign guard_cut = (cfg.prepath_guard > idx_mask) ? idx_mask : cfg.prepath_guard;
  assign reach_cut = (reach_sum > {1'b0, idx_mask}) ? idx_mask : reach_sum[IDX_W-1:0];
  assign guard_pos = $signed({2'b0, cross_idx}) - $signed({2'b0, guard_cut});
  assign far_pos = $signed({2'b0, cross_idx}) - $signed({2'b0, reach_cut});

  // Count back from the block before the guard's first block, leaving the guard's blocks
  // and the first path's own out. The block numbers before index 0 are negative, so the
  // span's block count needs no wrap.
  assign span_blocks = EXT_W'(near_block - far_block);
  assign room_blocks = prepath_block - first_block;

  always_comb begin
    prepath_count = COUNT_W'(PREPATH_BLOCKS);
    if (span_blocks < EXT_W'(prepath_count)) begin
      prepath_count = COUNT_W'(span_blocks);
    end
    if (room_blocks < BLOCK_W'(prepath_count)) begin
      prepath_count = COUNT_W'(room_blocks);
    end
    if (!cfg.prepath_en) begin
      prepath_count = '0;
    end
  end

  // Read the blocks once the threshold product has ended, the first one as the count is
  // formed. The chain can be released in the cycle that the last block maximum arrives,
  // because its compare ends at that edge.
  assign prepath_thresh = THRESH_W'(mult_result >>> 12);
  assign prepath_reading = (prepath_state == P_COUNT) || (prepath_state == P_READ);
  assign reads_left = (prepath_state == P_COUNT) ? prepath_count : prepath_left;
  assign prepath_issue = prepath_reading && (reads_left != '0) && !mult_busy;
  assign prepath_last = prepath_reading &&
      ((reads_left == '0) || (prepath_issue && reads_left == COUNT_W'(1)));
  assign prepath_done = ((prepath_state == P_IDLE) || prepath_last) && !mult_busy;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      prepath_state <= P_IDLE;
      prepath_valid <= 1'b0;
    end else begin
      prepath_valid <= prepath_issue;
      unique case (prepath_state)
        P_IDLE: if (cross_found) prepath_state <= P_BLOCKS;
        P_BLOCKS: prepath_state <= P_COUNT;
        P_COUNT, P_READ: prepath_state <= prepath_last ? P_IDLE : P_READ;
        default: prepath_state <= P_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (prepath_state == P_BLOCKS) begin
      first_block <= BLOCK_W'(cross_idx >> block_shift);
      prepath_block <= BLOCK_W'(guard_pos >>> block_shift) - 1'b1;
      near_block <= EXT_W'(guard_pos >>> block_shift);
      far_block <= EXT_W'(far_pos >>> block_shift);
      chain_lead <= cfg.lead_en && ((POS_W'(window_last) - cross_pos) > POS_W'(cfg.lead_span));
      chain_prepath <= 1'b0;
    end else if (prepath_reading) begin
      prepath_left <= reads_left - COUNT_W'(prepath_issue);
      if (prepath_issue) begin
        prepath_block <= prepath_block - 1'b1;
      end
    end
    if (prepath_valid && ({4'd0, rd.bmax_rd_data} > prepath_thresh)) begin
      chain_prepath <= 1'b1;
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

  // Share one log unit between the noise floor, the peak and the first path,
  // and keep the summary's two, which are gone once the chain is released
  logic [PWR_W-1:0] log_in;
  logic [LOG_W-1:0] log_out;
  logic [LOG_W-1:0] log_noise;
  logic [LOG_W-1:0] log_peak;

  always_comb begin
    unique case (state)
      S_MUL_NOISE: log_in = noise_floor;
      S_MUL_PEAK: log_in = rd.sum.peak_pwr;
      default: log_in = candidate_pwr;
    endcase
  end

  assign log_out = log8(log_in);

  always_ff @(posedge clk) begin
    if (state == S_MUL_NOISE) begin
      log_noise <= log_out;
    end
    if (state == S_MUL_PEAK) begin
      log_peak <= log_out;
    end
  end

  // Form the delays and release the chain
  logic [IDX_W:0] wrap_sum;
  logic wrap_now;
  logic wrapped;
  logic [DIST_W-1:0] local_dist;
  logic [IDX_W-1:0] spacing;

  assign wrap_sum = {1'b0, cross_idx} + {1'b0, cfg.precursor};
  assign wrap_now = wrap_sum >= (IDX_W + 1)'(size);

  always_ff @(posedge clk) begin
    if (state == S_DONE) begin
      wrapped <= wrap_now;
      cross_delay <= wrap_now ? DELAY_W'(cross_idx) - DELAY_W'(size) : DELAY_W'(cross_idx);
      local_dist <= DIST_W'(candidate_pos - cross_pos);
      spacing <= IDX_W'(POS_W'(window_last) - candidate_pos);
    end
  end

  assign rd.release_chain = (state == S_DONE);

  // Form the SNR and the line-of-sight ratio while the time product runs
  logic [LOG_W-1:0] log_fp;
  logic [LOG_W:0] snr_sum;
  logic [SNR_W-1:0] snr;
  logic [LOS_W-1:0] los_ratio;
  logic credible;

  // Keep the first path's log from the cycle that releases the chain, so the shared log unit
  // and its state decode stay off the credibility compare
  always_ff @(posedge clk) begin
    if (state == S_DONE) begin
      log_fp <= log_out;
    end
  end

  assign snr_sum = {1'b0, log_fp} + (LOG_W + 1)'(SNR_OFFSET);

  always_ff @(posedge clk) begin
    if (state == S_MUL_TIME) begin
      snr <= (snr_sum < {1'b0, log_noise}) ? '0 : SNR_W'(snr_sum - {1'b0, log_noise});
      los_ratio <= LOS_W'(log_peak - log_fp);
      credible <= have_path && !chain_sat && !chain_ovf &&
          ((snr_sum < {1'b0, log_noise}) ? '0 : SNR_W'(snr_sum - {1'b0, log_noise})) >= cfg.min_snr;
    end
  end

  // Combine chains by calibrated time
  logic signed [TIME_W-1:0] cal_time;
  logic best_valid;
  logic signed [TIME_W-1:0] best_time;
  logic any_sat;
  logic any_ovf;
  logic take_best;
  fp_result_t best;
  fp_result_t result;
  logic out_valid;

  logic earlier;
  logic before_second;
  logic second_valid;
  logic signed [TIME_W-1:0] second_time;
  logic [TIME_W:0] spread_gap;
  logic spread;
  logic signed [CAL_W-1:0] chain_rx_cal;
  logic cal_pending;

  // Read the chain's RX calibration as the chain starts, well before the product completes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cal_pending <= 1'b0;
    end else if (take) begin
      cal_pending <= 1'b1;
    end else if (cal_rd.gnt) begin
      cal_pending <= 1'b0;
    end
  end

  assign cal_rd.req   = cal_pending;
  assign cal_rd.index = TBL_AW'(TBL_RX_CAL_BASE) + TBL_AW'({chain_id, chain_bw});

  always_ff @(posedge clk) begin
    if (cal_rd.rvalid) begin
      chain_rx_cal <= cal_rd.rdata[CAL_W-1:0];
    end
  end

  assign cal_time = TIME_W'(mult_result) - TIME_W'(chain_rx_cal);

  // Compare as the product completes, so the update's wide enable starts at a flop
  always_ff @(posedge clk) begin
    if (state == S_MUL_TIME && mult_ready) begin
      earlier <= !best_valid || cal_time < best_time;
      before_second <= !second_valid || cal_time < second_time;
    end
  end

  assign take_best = (state == S_COMBINE) && credible && earlier;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      best_valid <= 1'b0;
      second_valid <= 1'b0;
      any_sat <= 1'b0;
      any_ovf <= 1'b0;
    end else if (state == S_COMBINE) begin
      any_sat <= any_sat || chain_sat;
      any_ovf <= any_ovf || chain_ovf;
      if (take_best) begin
        best_valid <= 1'b1;
      end
      if (credible && (earlier ? best_valid : before_second)) begin
        second_valid <= 1'b1;
      end
    end else if (out.valid && out.ready) begin
      best_valid <= 1'b0;
      second_valid <= 1'b0;
      any_sat <= 1'b0;
      any_ovf <= 1'b0;
    end
  end

  // Keep the runner-up's time for the chain spread. A new best hands its old time down.
  always_ff @(posedge clk) begin
    if (take_best) begin
      second_time <= best_time;
    end else if (state == S_COMBINE && credible && before_second) begin
      second_time <= cal_time;
    end
  end

  // Compare the two earliest credible times after the last chain
  assign spread_gap = {second_time[TIME_W-1], second_time} - {best_time[TIME_W-1], best_time};

  always_ff @(posedge clk) begin
    if (state == S_SPREAD) begin
      spread <= cfg.spread_en && second_valid && (spread_gap > (TIME_W + 1)'(cfg.spread_ps));
    end
  end

  always_ff @(posedge clk) begin
    if (take_best) begin
      best_time <= cal_time;
      best <= '0;
      best.credible <= 1'b1;
      best.chain <= chain_id;
      best.cross_idx <= cross_delay;
      best.peak_idx <= cross_delay + DELAY_W'(local_dist);
      best.fp_pwr <= candidate_pwr;
      best.snr <= snr;
      best.los_ratio <= los_ratio;
      best.los_spacing <= spacing;
      best.bexp <= chain_bexp;
      best.flags.wrapped <= wrapped;
      best.integrity.lead <= chain_lead;
      best.integrity.prepath <= chain_prepath;
    end
  end

  // Offer the result after the last chain
  always_comb begin
    result = best_valid ? best : '0;
    result.tag = chain_tag;
    result.bw = chain_bw;
    result.log2n = chain_log2n;
    result.credible = best_valid;
    result.flags.no_credible = !best_valid;
    result.flags.sat = any_sat;
    result.flags.ovf = any_ovf;
    result.integrity.spread = spread;
    result.integrity.rtt_floor = 1'b0;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      out_valid <= 1'b0;
    end else if (state == S_SPREAD) begin
      out_valid <= 1'b1;
    end else if (out.ready) begin
      out_valid <= 1'b0;
    end
  end

  // Hold the result in the best-chain registers, which no chain can change
  // until the result is accepted
  assign out.data = result;

  assign out.valid = out_valid;

endmodule
