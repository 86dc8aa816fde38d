// Refinement test wrapper

module tb_refine_unit
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                abort,
    input  logic                                cfg_enable,
    input  logic        [                  7:0] cfg_fit_tol,
    input  logic        [                 15:0] cfg_path_thresh,
    input  logic        [CAL_ENTRIES*CAL_W-1:0] rx_cal,
    input  logic                                fp_valid,
    output logic                                fp_ready,
    input  logic        [            TAG_W-1:0] fp_tag,
    input  logic        [             BW_W-1:0] fp_bw,
    input  logic                                fp_credible,
    input  logic        [          CHAIN_W-1:0] fp_chain,
    input  logic        [          LOG2N_W-1:0] fp_log2n,
    input  logic signed [            IDX_W+1:0] fp_cross_idx,
    input  logic signed [            IDX_W+1:0] fp_peak_idx,
    input  logic        [            SNR_W-1:0] fp_snr,
    input  logic        [            LOS_W-1:0] fp_los_ratio,
    input  logic        [            IDX_W-1:0] fp_los_spacing,
    input  logic        [                  7:0] fp_flags,
    input  logic        [                  3:0] fp_integrity,
    input  logic                                best_valid,
    input  logic        [          CHAIN_W-1:0] best_chain,
    input  logic        [          LOG2N_W-1:0] best_log2n,
    input  logic        [            MAP_W-1:0] best_map,
    output logic                                req_valid,
    input  logic                                req_ready,
    output logic        [                  2:0] req_pass,
    output logic signed [            IDX_W+1:0] req_center,
    input  logic                                zoom_valid,
    output logic                                zoom_ready,
    input  logic signed [            CIR_W-1:0] zoom_re,
    input  logic signed [            CIR_W-1:0] zoom_im,
    input  logic        [            IDX_W-1:0] zoom_idx,
    input  logic                                zoom_last,
    input  logic                                zoom_zoom,
    input  logic        [                  2:0] zoom_pass,
    input  logic        [           BEXP_W-1:0] zoom_bexp,
    input  logic                                zoom_sat,
    input  logic                                zoom_ovf,
    input  logic                                grant,
    input  logic                                win_req,
    input  logic        [                  1:0] win_op,
    input  logic        [                 15:0] win_addr,
    input  logic        [                 31:0] win_wdata,
    output logic                                win_ack,
    output logic        [                 31:0] win_rdata,
    output logic                                win_err,
    output logic                                res_valid,
    input  logic                                res_ready,
    output logic        [            TAG_W-1:0] res_tag,
    output logic                                res_ok,
    output logic        [          CHAIN_W-1:0] res_chain,
    output logic signed [             FP_W-1:0] res_fp_pos,
    output logic        [            SNR_W-1:0] res_snr,
    output logic        [            LOS_W-1:0] res_los_ratio,
    output logic        [            IDX_W-1:0] res_los_spacing,
    output logic        [                  7:0] res_flags,
    output logic        [                  3:0] res_integrity,
    output logic                                path_release,
    output logic                                mul_busy,
    output logic                                fine_en
);

  localparam int unsigned MUL_LATENCY = 3;

  swr_vr_if #(
      .T(fp_result_t)
  ) fp_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(meas_result_t)
  ) result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_replay_if replay (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(CIR_W)
  ) zoom_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cmul_if #(
      .AW(18),
      .BW(18),
      .PW(37)
  ) cmul (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if #(
      .AW(16),
      .DW(32)
  ) pulse_win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  refine_cfg_t cfg;
  fp_result_t fp_data;
  blk_info_t info;
  meas_result_t res;

  // Configuration
  assign cfg.enable = cfg_enable;
  assign cfg.fit_tol = cfg_fit_tol;
  assign cfg.path_thresh = cfg_path_thresh;

  // RX calibration behind its read port
  swr_tbl_rd_if cal_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_cal_store u_cal_store (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_cal(rx_cal),
      .port  (cal_rd.store)
  );

  // Detector result
  always_comb begin
    fp_data = '0;
    fp_data.tag = fp_tag;
    fp_data.bw = bw_e'(fp_bw);
    fp_data.credible = fp_credible;
    fp_data.chain = fp_chain;
    fp_data.log2n = fp_log2n;
    fp_data.cross_idx = fp_cross_idx;
    fp_data.peak_idx = fp_peak_idx;
    fp_data.snr = fp_snr;
    fp_data.los_ratio = fp_los_ratio;
    fp_data.los_spacing = fp_los_spacing;
    fp_data.flags = fp_flags_t'(fp_flags);
    fp_data.integrity = integ_t'(fp_integrity);
  end

  assign fp_in.valid = fp_valid;
  assign fp_in.data = fp_data;
  assign fp_ready = fp_in.ready;

  // Replay port
  assign replay.best_valid = best_valid;
  assign replay.best_chain = best_chain;
  assign replay.best_log2n = best_log2n;
  assign replay.best_map = best_map;
  assign replay.req_ready = req_ready;
  assign replay.pass_done = 1'b0;
  assign req_valid = replay.req_valid;
  assign req_pass = replay.req_pass;
  assign req_center = replay.req_center;

  // Zoom samples
  always_comb begin
    info = '0;
    info.zoom = zoom_zoom;
    info.zoom_pass = zoom_pass;
    info.bexp = zoom_bexp;
    info.sat = zoom_sat;
    info.ovf = zoom_ovf;
    info.log2n = best_log2n;
    info.last_chain = 1'b1;
  end

  assign zoom_in.valid = zoom_valid;
  assign zoom_in.re = zoom_re;
  assign zoom_in.im = zoom_im;
  assign zoom_in.idx = zoom_idx;
  assign zoom_in.last = zoom_last;
  assign zoom_in.info = info;
  assign zoom_ready = zoom_in.ready;

  // Stand-in for the ingest's multiplier, products after three cycles
  logic [MUL_LATENCY-1:0] mul_valid;
  logic signed [MUL_LATENCY-1:0][36:0] mul_re;
  logic signed [MUL_LATENCY-1:0][36:0] mul_im;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[MUL_LATENCY-2:0], cmul.in_valid && cmul.grant};
    end
    mul_re[0] <= 37'(cmul.a_re * cmul.b_re) - 37'(cmul.a_im * cmul.b_im);
    mul_im[0] <= 37'(cmul.a_re * cmul.b_im) + 37'(cmul.a_im * cmul.b_re);
    for (int i = 1; i < MUL_LATENCY; i++) begin
      mul_re[i] <= mul_re[i-1];
      mul_im[i] <= mul_im[i-1];
    end
  end

  assign cmul.grant = grant;
  assign cmul.out_valid = mul_valid[MUL_LATENCY-1];
  assign cmul.p_re = mul_re[MUL_LATENCY-1];
  assign cmul.p_im = mul_im[MUL_LATENCY-1];
  assign mul_busy = |mul_valid;


  // Host window
  assign pulse_win.req = win_req;
  assign pulse_win.op = win_op_e'(win_op);
  assign pulse_win.addr = win_addr;
  assign pulse_win.wdata = win_wdata;
  assign win_ack = pulse_win.ack;
  assign win_rdata = pulse_win.rdata;
  assign win_err = pulse_win.err;

  // Result
  assign result.ready = res_ready;
  assign res_valid = result.valid;
  assign res = result.data;
  assign res_tag = res.tag;
  assign res_ok = res.valid;
  assign res_chain = res.chain;
  assign res_fp_pos = res.fp_pos;
  assign res_snr = res.snr;
  assign res_los_ratio = res.los_ratio;
  assign res_los_spacing = res.los_spacing;
  assign res_flags = res.flags;
  assign res_integrity = res.integrity;

  // Stand-in for the power RAM's fine port
  swr_fine_if fine (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign fine_en = fine.en;

  swr_ram_sp #(
      .DEPTH(128),
      .WIDTH(2 * CIR_W)
  ) u_fine (
      .clk  (clk),
      .en   (fine.en),
      .we   (fine.we),
      .addr (fine.addr),
      .wdata(fine.wdata),
      .rdata(fine.rdata)
  );

  swr_refine u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (abort),
      .cfg         (cfg),
      .cal_rd      (cal_rd),
      .fp_in       (fp_in),
      .replay      (replay),
      .zoom_in     (zoom_in),
      .cmul        (cmul),
      .pulse_win   (pulse_win),
      .fine        (fine),
      .result      (result),
      .path_release(path_release)
  );

endmodule
