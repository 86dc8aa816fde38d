// First-path detector test wrapper

module tb_fpdet_path
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic                                abort,
    input  logic        [            IDX_W-1:0] tail_start,
    input  logic        [                  3:0] tail_log2len,
    input  logic        [                 15:0] noise_k,
    input  logic        [                 15:0] peak_f,
    input  logic        [            IDX_W-1:0] window,
    input  logic        [            IDX_W-1:0] precursor,
    input  logic        [            SNR_W-1:0] min_snr,
    input  logic                                lead_en,
    input  logic                                spread_en,
    input  logic                                prepath_en,
    input  logic        [            IDX_W-1:0] lead_span,
    input  logic        [   INTEG_SPREAD_W-1:0] spread_ps,
    input  logic        [            IDX_W-1:0] prepath_span,
    input  logic        [            IDX_W-1:0] prepath_guard,
    input  logic        [                 15:0] prepath_k,
    input  logic        [CAL_ENTRIES*CAL_W-1:0] rx_cal,
    input  logic                                in_valid,
    output logic                                in_ready,
    input  logic signed [            CIR_W-1:0] in_re,
    input  logic signed [            CIR_W-1:0] in_im,
    input  logic        [            IDX_W-1:0] in_idx,
    input  logic                                in_last,
    input  logic        [            TAG_W-1:0] in_tag,
    input  logic        [             BW_W-1:0] in_bw,
    input  logic        [          LOG2N_W-1:0] in_log2n,
    input  logic        [          CHAIN_W-1:0] in_chain,
    input  logic                                in_last_chain,
    input  logic                                in_sat,
    input  logic                                in_ovf,
    input  logic        [           BEXP_W-1:0] in_bexp,
    output logic                                release_chain,
    output logic                                pwr_rd_en,
    output logic                                bmax_rd_en,
    output logic                                out_valid,
    input  logic                                out_ready,
    output logic        [            TAG_W-1:0] out_tag,
    output logic        [             BW_W-1:0] out_bw,
    output logic                                out_credible,
    output logic        [          CHAIN_W-1:0] out_chain,
    output logic        [          LOG2N_W-1:0] out_log2n,
    output logic signed [            IDX_W+1:0] out_cross_idx,
    output logic signed [            IDX_W+1:0] out_peak_idx,
    output logic        [            PWR_W-1:0] out_fp_pwr,
    output logic        [            SNR_W-1:0] out_snr,
    output logic        [            LOS_W-1:0] out_los_ratio,
    output logic        [            IDX_W-1:0] out_los_spacing,
    output logic        [           BEXP_W-1:0] out_bexp,
    output logic        [                  7:0] out_flags,
    output logic        [                  3:0] out_integrity
);

  swr_cplx_if #(
      .W(CIR_W)
  ) cir (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cir_rd_if store (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(fp_result_t)
  ) result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  cir_cfg_t cir_cfg;
  det_cfg_t det_cfg;

  assign cir_cfg.tail_start = tail_start;
  assign cir_cfg.tail_log2len = tail_log2len;
  assign det_cfg.noise_k = noise_k;
  assign det_cfg.peak_f = peak_f;
  assign det_cfg.window = window;
  assign det_cfg.precursor = precursor;
  assign det_cfg.min_snr = min_snr;
  assign det_cfg.lead_en = lead_en;
  assign det_cfg.spread_en = spread_en;
  assign det_cfg.prepath_en = prepath_en;
  assign det_cfg.lead_span = lead_span;
  assign det_cfg.spread_ps = spread_ps;
  assign det_cfg.prepath_span = prepath_span;
  assign det_cfg.prepath_guard = prepath_guard;
  assign det_cfg.prepath_k = prepath_k;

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

  assign cir.valid = in_valid;
  assign in_ready = cir.ready;
  assign cir.re = in_re;
  assign cir.im = in_im;
  assign cir.idx = in_idx;
  assign cir.last = in_last;

  always_comb begin
    cir.info = '0;
    cir.info.tag = in_tag;
    cir.info.bw = bw_e'(in_bw);
    cir.info.log2n = in_log2n;
    cir.info.chain = in_chain;
    cir.info.last_chain = in_last_chain;
    cir.info.sat = in_sat;
    cir.info.ovf = in_ovf;
    cir.info.bexp = in_bexp;
  end

  assign release_chain = store.release_chain;
  assign pwr_rd_en = store.pwr_rd_en;
  assign bmax_rd_en = store.bmax_rd_en;

  assign out_valid = result.valid;
  assign result.ready = out_ready;
  assign out_tag = result.data.tag;
  assign out_bw = result.data.bw;
  assign out_credible = result.data.credible;
  assign out_chain = result.data.chain;
  assign out_log2n = result.data.log2n;
  assign out_cross_idx = result.data.cross_idx;
  assign out_peak_idx = result.data.peak_idx;
  assign out_fp_pwr = result.data.fp_pwr;
  assign out_snr = result.data.snr;
  assign out_los_ratio = result.data.los_ratio;
  assign out_los_spacing = result.data.los_spacing;
  assign out_bexp = result.data.bexp;
  assign out_flags = result.data.flags;
  assign out_integrity = result.data.integrity;

  // The fine port stays idle here
  swr_fine_if fine (
      .clk  (clk),
      .rst_n(rst_n)
  );

  assign fine.en = 1'b0;
  assign fine.we = 1'b0;
  assign fine.addr = '0;
  assign fine.wdata = '0;

  swr_cir_power u_power (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cfg  (cir_cfg),
      .in   (cir),
      .rd   (store),
      .fine (fine)
  );

  swr_fp_detect u_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(abort),
      .cfg  (det_cfg),
      .cal_rd(cal_rd),
      .rd   (store),
      .out  (result)
  );

endmodule
