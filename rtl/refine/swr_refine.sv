// Fractional first-path refinement

module swr_refine
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                clk,
    input  logic                rst_n,
    input  logic                abort,
    input  refine_cfg_t         cfg,
           swr_tbl_rd_if.client cal_rd,
           swr_vr_if.dst        fp_in,
           swr_replay_if.refine replay,
           swr_cplx_if.dst      zoom_in,
           swr_cmul_if.user     cmul,
           swr_win_if.unit      pulse_win,
           swr_fine_if.user     fine,
           swr_vr_if.src        result,
    output logic                path_release
);

  localparam int unsigned SMP_W = CIR_W;
  localparam int unsigned FINE_W = 2 * SMP_W;
  localparam int unsigned POINTS = 128;
  localparam int unsigned PT_W = $clog2(POINTS);
  localparam int unsigned SPAN = 16;
  localparam int unsigned LEAD = 4;
  localparam int unsigned PASSES = 8;
  localparam int unsigned TAU_W = 14;
  localparam int unsigned PWORD_AW = 7;
  localparam int unsigned PWORD_W = 64;
  localparam int unsigned PULSE_WORDS = 256;
  localparam int unsigned DELAY_W = IDX_W + 2;
  localparam int unsigned DIFF_W = CAL_W + 1;
  localparam int unsigned SCALE_W = 19;
  localparam int unsigned PROD_W = DIFF_W + SCALE_W + 1;
  localparam int unsigned HIGH_W = SCALE_W + 2;
  localparam int unsigned ROUND_W = PROD_W + 1;
  localparam int unsigned POS_W = 26;
  localparam int unsigned BASE_W = POS_W - FP_FRAC_W;
  localparam int unsigned CAL_SHIFT = 24;
  localparam int unsigned CAL_SHIFT_W = $clog2(CAL_SHIFT + 1);
  localparam logic [SCALE_W-1:0] CAL_SCALE = SCALE_W'(343597);
  localparam int unsigned BEXP_D_W = BEXP_W + 1;
  localparam int unsigned CAL_BIT_W = $clog2(DIFF_W);

  typedef enum logic [3:0] {
    T_IDLE,
    T_BEST,
    T_SCALE,
    T_OFFSET,
    T_XREF,
    T_BASE,
    T_ZOOM,
    T_GRANT,
    T_FIT,
    T_DIFF,
    T_CHECK,
    T_RESULT,
    T_RELEASE
  } state_e;

  state_e state;

  // Accept the detector's first path
  logic take;
  /* verilator lint_off UNUSEDSIGNAL */  // size, power and exponent come from the best chain
  fp_result_t first_in;
  /* verilator lint_on UNUSEDSIGNAL */
  bw_e first_bw;
  chain_t first_chain;
  logic signed [DELAY_W-1:0] first_cross;
  logic [7:0] fit_tol;
  logic [15:0] path_thresh;

  assign fp_in.ready = (state == T_IDLE) && rst_n;
  assign take = fp_in.valid && fp_in.ready;
  assign first_in = fp_in.data;

  always_ff @(posedge clk) begin
    if (take) begin
      first_bw <= first_in.bw;
      first_chain <= first_in.chain;
      first_cross <= first_in.cross_idx;
      fit_tol <= cfg.fit_tol;
      path_thresh <= cfg.path_thresh;
    end
  end

  // Map the crossing into the best chain's frame
  chain_t best_chain;
  logic [LOG2N_W-1:0] best_log2n;
  logic [MAP_W-1:0] best_map;
  logic signed [DIFF_W-1:0] cal_diff;
  logic signed [HIGH_W-1:0] cal_high;
  logic signed [HIGH_W-1:0] cal_term;
  logic signed [HIGH_W-1:0] cal_sum;
  logic signed [PROD_W-1:0] cal_prod;
  logic [CAL_SHIFT_W-1:0] cal_right;
  logic signed [ROUND_W-1:0] cal_round;
  logic [CAL_BIT_W-1:0] cal_bit;
  logic signed [DIFF_W-1:0] cal_next;
  logic signed [POS_W-1:0] offset;
  logic [TAU_W-1:0] first_tau;
  logic signed [POS_W-1:0] xref;
  logic signed [BASE_W-1:0] base;

  // Read the RX calibration of the detector's chain, then of the best chain. Each word comes
  // in the cycle after its grant, when the count of grants already includes it.
  logic [1:0] cal_asked;
  logic signed [DIFF_W-1:0] cal_word;

  assign cal_rd.req = (state == T_BEST) && replay.best_valid && (cal_asked != 2'd2);
  assign cal_rd.index = TBL_AW'(TBL_RX_CAL_BASE) +
      TBL_AW'(cal_asked[0] ? {replay.best_chain, first_bw} : {first_chain, first_bw});

  always_ff @(posedge clk) begin
    if (!rst_n || state != T_BEST) begin
      cal_asked <= '0;
    end else if (cal_rd.gnt) begin
      cal_asked <= cal_asked + 1'b1;
    end
  end

  // Form the difference in the difference register as the two words arrive
  assign cal_word = DIFF_W'($signed(cal_rd.rdata[CAL_W-1:0]));
  assign cal_next = !cal_rd.rvalid ? cal_diff :
      (cal_asked == 2'd1) ? -cal_word : cal_diff + cal_word;
  assign cal_sum = cal_high + cal_term;
  assign cal_prod = {cal_high[PROD_W-DIFF_W-1:0], cal_diff};

  // Round and shift right by 24 - bw rather than scale the product up by 2^bw, so that
  // the sum needs one bit more than the product at every bandwidth and never wraps
  assign cal_right = CAL_SHIFT_W'(CAL_SHIFT) - CAL_SHIFT_W'(first_bw);
  assign cal_round = ROUND_W'(cal_prod) + (ROUND_W'(1) << (cal_right - 1'b1));

  // Multiply the difference by the constant, low bit first with the sign bit's
  // weight negative; the product's low half shifts into the difference register
  function automatic logic signed [HIGH_W-1:0] cal_addend(logic bit_set, logic sign_bit);
    if (!bit_set) begin
      return '0;
    end
    return sign_bit ? -HIGH_W'(CAL_SCALE) : HIGH_W'(CAL_SCALE);
  endfunction

  always_ff @(posedge clk) begin
    unique case (state)
      T_BEST: begin
        best_chain <= replay.best_chain;
        best_log2n <= replay.best_log2n;
        best_map <= replay.best_map;
        cal_diff <= cal_next;
        cal_high <= '0;
        cal_term <= cal_addend(cal_next[0], 1'b0);
        cal_bit <= '0;
      end
      T_SCALE: begin
        cal_high <= cal_sum >>> 1;
        cal_diff <= {cal_sum[0], cal_diff[DIFF_W-1:1]};
        cal_term <= cal_addend(cal_diff[1], cal_bit == CAL_BIT_W'(DIFF_W - 2));
        cal_bit  <= cal_bit + 1'b1;
      end
      T_OFFSET: begin
        offset <= POS_W'(cal_round >>> cal_right);
      end
      T_XREF: begin
        xref <= (POS_W'(first_cross) <<< FP_FRAC_W) + offset;
      end
      T_BASE: begin
        base <= BASE_W'(xref >>> FP_FRAC_W) - BASE_W'(LEAD);
      end
      T_DIFF: begin
        // The window starts 4 samples before the crossing's sample, so the
        // crossing lies xref[9:0] + 4096 after the window's first point
        offset <= POS_W'(first_tau) - POS_W'({3'(LEAD), xref[FP_FRAC_W-1:0]});
      end
      default: begin
      end
    endcase
  end

  // Request the eight zoom passes in order
  logic [3:0] pass_count;
  logic [3:0] block_count;

  assign replay.req_valid  = (state == T_ZOOM) && (pass_count < 4'(PASSES));
  assign replay.req_pass   = pass_count[2:0];
  assign replay.req_center = DELAY_W'(base);

  // Place each zoom beat on its fine point
  logic beat;
  logic have_reference;
  logic [BEXP_W-1:0] reference;
  logic signed [BEXP_D_W-1:0] exp_diff;
  logic [IDX_W-1:0] index_mask;
  logic [IDX_W-1:0] rel;
  logic [2:0] zoom_pass;
  logic keep;
  logic [PT_W-1:0] fine_point;

  assign zoom_in.ready = rst_n;
  assign beat = zoom_in.valid && zoom_in.ready && (state == T_ZOOM) && zoom_in.info.zoom;
  assign exp_diff = have_reference ? BEXP_D_W'(zoom_in.info.bexp) - BEXP_D_W'(reference) : '0;
  assign index_mask = IDX_W'((1 << best_log2n) - 1);
  assign rel = (zoom_in.idx - IDX_W'(base)) & index_mask;
  assign zoom_pass = zoom_in.info.zoom_pass;

  always_comb begin
    keep = 1'b0;
    fine_point = '0;
    if (zoom_pass == '0) begin
      keep = rel < IDX_W'(SPAN);
      fine_point = PT_W'({rel, 3'b0});
    end else begin
      keep = (rel >= IDX_W'(1)) && (rel <= IDX_W'(SPAN));
      fine_point = PT_W'({rel, 3'b0}) - PT_W'(zoom_pass);
    end
  end

  // Align a pass to the reference exponent
  function automatic logic signed [SMP_W-1:0] align(logic signed [SMP_W-1:0] value,
                                                    logic signed [BEXP_D_W-1:0] shift);
    logic signed [2*SMP_W-1:0] wide;
    if (shift >= 0) begin
      wide = (2 * SMP_W)'(value) <<< ((shift > BEXP_D_W'(SMP_W)) ? BEXP_D_W'(SMP_W) : shift);
      if (wide > (2 * SMP_W)'((1 << (SMP_W - 1)) - 1)) begin
        return SMP_W'((1 << (SMP_W - 1)) - 1);
      end else if (wide < -(2 * SMP_W)'(1 << (SMP_W - 1))) begin
        return SMP_W'(-(1 << (SMP_W - 1)));
      end
      return SMP_W'(wide);
    end
    return value >>> (-shift);
  endfunction

  logic capture;
  logic zoom_sat;
  logic zoom_ovf;

  assign capture = beat && keep;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      have_reference <= 1'b0;
      pass_count <= '0;
      block_count <= '0;
      zoom_sat <= 1'b0;
      zoom_ovf <= 1'b0;
    end else begin
      if (state == T_IDLE) begin
        have_reference <= 1'b0;
        pass_count <= '0;
        block_count <= '0;
        zoom_sat <= 1'b0;
        zoom_ovf <= 1'b0;
      end
      if (replay.req_valid && replay.req_ready) begin
        pass_count <= pass_count + 1'b1;
      end
      if (beat && !have_reference) begin
        have_reference <= 1'b1;
        reference <= zoom_in.info.bexp;
      end
      if (beat && zoom_in.last) begin
        block_count <= block_count + 1'b1;
        zoom_sat <= zoom_sat || zoom_in.info.sat;
        zoom_ovf <= zoom_ovf || zoom_in.info.ovf;
      end
    end
  end

  // Fit engine
  logic fit_start;
  logic fit_done;
  logic fit_fine_rd;
  logic [PT_W-1:0] fit_fine_addr;
  logic [FINE_W-1:0] fine_rdata;
  logic fit_pulse_rd;
  logic [PWORD_AW-1:0] fit_pulse_addr;
  logic [PWORD_W-1:0] pulse_rdata;

  swr_refine_fit u_fit (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .start      (fit_start),
      .map        (best_map),
      .path_thresh(path_thresh),
      .done       (fit_done),
      .first_tau  (first_tau),
      .fine_rd    (fit_fine_rd),
      .fine_addr  (fit_fine_addr),
      .fine_data  (fine_rdata),
      .pulse_rd   (fit_pulse_rd),
      .pulse_addr (fit_pulse_addr),
      .pulse_data (pulse_rdata),
      .cmul       (cmul)
  );

  // Fine response in the power RAM, written by the zoom and read by the fit.
  // A kept beat is written a cycle after it arrives, so that the IFFT's
  // output queue does not reach the RAM enables in the same cycle. The beat
  // is held as it came with its exponent difference, and aligned on the way
  // to the RAM, because the block's exponent is looked up behind the queue.
  // The fit starts at least two cycles after the last beat.
  logic fine_write;
  logic [PT_W-1:0] fine_write_point;
  logic signed [SMP_W-1:0] fine_write_re;
  logic signed [SMP_W-1:0] fine_write_im;
  logic signed [BEXP_D_W-1:0] fine_write_shift;

  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      fine_write <= 1'b0;
    end else begin
      fine_write <= capture;
    end
  end

  always_ff @(posedge clk) begin
    if (capture) begin
      fine_write_point <= fine_point;
      fine_write_re    <= zoom_in.re;
      fine_write_im    <= zoom_in.im;
      fine_write_shift <= exp_diff;
    end
  end

  assign fine.en = fine_write || fit_fine_rd;
  assign fine.we = fine_write;
  assign fine.addr = fine_write ? fine_write_point : fit_fine_addr;
  assign fine.wdata = {align(fine_write_re, fine_write_shift), align(fine_write_im, fine_write_shift)};
  assign fine_rdata = fine.rdata;

  // Pulse tables, shared by the fit and the host window
  typedef enum logic [2:0] {
    H_IDLE,
    H_READ,
    H_MERGE,
    H_ERROR,
    H_GAP
  } host_state_e;

  host_state_e host_state;
  logic host_ok;
  logic host_go;
  logic host_bad;
  logic host_upper;
  logic pulse_en;
  logic pulse_we;
  logic [PWORD_AW-1:0] pulse_addr;
  logic [PWORD_W-1:0] pulse_wdata;

  assign host_ok = (state != T_GRANT) && (state != T_FIT);
  assign host_go = (host_state == H_IDLE) && pulse_win.req && host_ok;
  assign host_bad = !(pulse_win.op == WIN_READ || pulse_win.op == WIN_WRITE) ||
      (pulse_win.addr >= 16'(PULSE_WORDS));

  // The request is held until its acknowledgment, so the merge reads it directly
  assign host_upper = pulse_win.addr[0];

  always_comb begin
    pulse_en = fit_pulse_rd;
    pulse_we = 1'b0;
    pulse_addr = fit_pulse_addr;
    pulse_wdata = pulse_rdata;
    if (host_go && !host_bad) begin
      pulse_en   = 1'b1;
      pulse_addr = pulse_win.addr[PWORD_AW:1];
    end else if (host_state == H_MERGE) begin
      pulse_en   = 1'b1;
      pulse_we   = 1'b1;
      pulse_addr = pulse_win.addr[PWORD_AW:1];
      if (host_upper) begin
        pulse_wdata[63:32] = pulse_win.wdata;
      end else begin
        pulse_wdata[31:0] = pulse_win.wdata;
      end
    end
  end

  swr_ram_sp #(
      .DEPTH(1 << PWORD_AW),
      .WIDTH(PWORD_W)
  ) u_pulse (
      .clk  (clk),
      .en   (pulse_en),
      .we   (pulse_we),
      .addr (pulse_addr),
      .wdata(pulse_wdata),
      .rdata(pulse_rdata)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_state <= H_IDLE;
    end else begin
      unique case (host_state)
        H_IDLE: begin
          if (host_go) begin
            host_state <= host_bad ? H_ERROR : (pulse_win.op == WIN_WRITE) ? H_MERGE : H_READ;
          end
        end
        H_READ, H_MERGE, H_ERROR: host_state <= H_GAP;
        default: host_state <= H_IDLE;
      endcase
    end
  end

  assign pulse_win.ack = (host_state == H_READ) || (host_state == H_MERGE) ||
      (host_state == H_ERROR);
  assign pulse_win.err = (host_state == H_ERROR);
  assign pulse_win.rdata = (host_state != H_READ) ? '0 :
      host_upper ? pulse_rdata[63:32] : pulse_rdata[31:0];

  // Position and check of the first path
  logic reject;
  logic signed [POS_W-1:0] tolerance;

  // The calibration offset is spent by now, so its register keeps the difference
  assign tolerance = $signed(POS_W'({fit_tol, 7'b0}));
  assign reject = (offset > tolerance) || (offset < -tolerance);

  // Build the result
  meas_result_t out;

  always_ff @(posedge clk) begin
    if (take) begin
      out.tag <= first_in.tag;
      out.valid <= first_in.credible && !cfg.enable;
      out.chain <= first_in.chain;
      out.fp_pos <= first_in.credible && !cfg.enable ?
          FP_W'(POS_W'(first_in.peak_idx) <<< FP_FRAC_W) : '0;
      out.snr <= first_in.snr;
      out.los_ratio <= first_in.los_ratio;
      out.los_spacing <= first_in.los_spacing;
      out.flags <= first_in.flags;
      out.integrity <= first_in.integrity;
      out.flags.fit_fallback <= first_in.credible && !cfg.enable;
    end else if (state == T_CHECK) begin
      out.valid <= !reject;
      out.chain <= best_chain;
      out.fp_pos <= reject ? '0 : FP_W'((POS_W'(base) <<< FP_FRAC_W) + POS_W'(first_tau));
      out.flags.sat <= out.flags.sat || zoom_sat;
      out.flags.ovf <= out.flags.ovf || zoom_ovf;
      out.flags.fit_reject <= reject;
    end
  end

  assign result.valid = (state == T_RESULT);
  assign result.data = out;
  assign fit_start = (state == T_GRANT) && cmul.grant && (host_state == H_IDLE);

  // Sequence one measurement
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      state <= T_IDLE;
      path_release <= 1'b0;
    end else begin
      path_release <= result.valid && result.ready;
      unique case (state)
        T_IDLE: begin
          if (take) begin
            state <= (first_in.credible && cfg.enable) ? T_BEST : T_RESULT;
          end
        end
        T_BEST: begin
          if (cal_asked == 2'd2 && !cal_rd.rvalid) begin
            state <= T_SCALE;
          end
        end
        T_SCALE: begin
          if (cal_bit == CAL_BIT_W'(DIFF_W - 1)) begin
            state <= T_OFFSET;
          end
        end
        T_OFFSET: state <= T_XREF;
        T_XREF: state <= T_BASE;
        T_BASE: state <= T_ZOOM;
        T_ZOOM: begin
          if (block_count == 4'(PASSES)) begin
            state <= T_GRANT;
          end
        end
        T_GRANT: begin
          if (fit_start) begin
            state <= T_FIT;
          end
        end
        T_FIT: begin
          if (fit_done) begin
            state <= T_DIFF;
          end
        end
        T_DIFF: state <= T_CHECK;
        T_CHECK: state <= T_RESULT;
        T_RESULT: begin
          if (result.ready) begin
            state <= T_RELEASE;
          end
        end
        T_RELEASE: state <= T_IDLE;
        default: state <= T_IDLE;
      endcase
    end
  end

endmodule
