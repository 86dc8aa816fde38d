// Scrubwren FTM core

module swr_core
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter int unsigned NUM_CHAINS    = 4,
    parameter int unsigned LOG2N_MAX     = 11,
    parameter int unsigned BW_MAX        = 3,
    parameter int unsigned NUM_SESSIONS  = 256,
    parameter bit          HAS_INITIATOR = 1'b1,
    parameter bit          HAS_AVG       = 1'b1,
    parameter bit          HAS_RING      = 1'b1
) (
    input logic clk,
    input logic rst_n,

    // PHY tone stream
    input logic        s_tone_tvalid,
    input logic [31:0] s_tone_tdata,
    input logic [10:0] s_tone_tuser,
    input logic        s_tone_tlast,

    // PHY timing event and CFO
    input logic                phy_evt_valid,
    input logic                phy_evt_kind,
    input logic [   TAG_W-1:0] phy_evt_tag,
    input logic [    BW_W-1:0] phy_evt_bw,
    input logic [   MAP_W-1:0] phy_evt_map,
    input logic [ CHAIN_W-1:0] phy_evt_chain,
    input logic [COARSE_W-1:0] phy_evt_coarse,
    input logic [  TOFF_W-1:0] phy_evt_toff,
    input logic [ PHASE_W-1:0] phy_evt_phase,
    input logic                phy_cfo_valid,
    input logic [   TAG_W-1:0] phy_cfo_tag,
    input logic [   CFO_W-1:0] phy_cfo_hz,

    // MAC send request
    output logic                 mac_req_valid,
    input  logic                 mac_req_ready,
    output logic [SESSION_W-1:0] mac_req_session,
    output logic [  TOKEN_W-1:0] mac_req_token,
    output logic                 mac_req_role,
    output logic [MAC_FMT_W-1:0] mac_req_format,
    output logic                 mac_req_fu_valid,
    output logic [  TOKEN_W-1:0] mac_req_fu_token,
    output logic [     TS_W-1:0] mac_req_fu_t1,
    output logic [     TS_W-1:0] mac_req_fu_t4,

    // MAC TX-done
    input  logic                 mac_txd_valid,
    output logic                 mac_txd_ready,
    input  logic [SESSION_W-1:0] mac_txd_session,
    input  logic [  TOKEN_W-1:0] mac_txd_token,
    input  logic [    TAG_W-1:0] mac_txd_tag,
    input  logic                 mac_txd_kind,
    input  logic [          1:0] mac_txd_status,

    // MAC received frame
    input  logic                 mac_rx_valid,
    output logic                 mac_rx_ready,
    input  logic [SESSION_W-1:0] mac_rx_session,
    input  logic [  TOKEN_W-1:0] mac_rx_token,
    input  logic [    TAG_W-1:0] mac_rx_tag,
    input  logic [          1:0] mac_rx_kind,
    input  logic                 mac_rx_fu_valid,
    input  logic [  TOKEN_W-1:0] mac_rx_fu_token,
    input  logic [     TS_W-1:0] mac_rx_fu_ta,
    input  logic [     TS_W-1:0] mac_rx_fu_tb,

    // Host AXI4-Lite slave and interrupt
    input  logic [ADDR_W-1:0] s_axil_awaddr,
    input  logic [       2:0] s_axil_awprot,
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [       3:0] s_axil_wstrb,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    output logic [       1:0] s_axil_bresp,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    input  logic [ADDR_W-1:0] s_axil_araddr,
    input  logic [       2:0] s_axil_arprot,
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,
    output logic              irq,

    // AXI4 ring master
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  1:0] m_axi_bresp,
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready
);

  // Configuration and status
  core_cfg_t cfg;
  ts_t time_now;
  epoch_t epoch_now;
  logic sched_sweep_busy;
  logic matcher_sweep_busy;
  logic sweep_busy;
  logic path_release;
  logic meas_abort;

  // Unit interfaces
  swr_ftab_meas_if ftab_meas (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_ftab_join_if ftab_join (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(TONE_W)
  ) ifft_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(CIR_W)
  ) ifft_out (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(CIR_W)
  ) cir_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(CIR_W)
  ) zoom_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cir_rd_if cir_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_fine_if fine (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(fp_result_t)
  ) fp_result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(meas_result_t)
  ) meas_result (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_replay_if replay (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cmul_if cmul (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if sess_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if tone_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if pulse_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cal_if cal_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if tbl_admit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if tbl_toa (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if tbl_detect (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if tbl_refine (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(mac_req_t)
  ) mac_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(mac_txdone_t)
  ) mac_txdone (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(mac_rx_t)
  ) mac_rx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_xchg_if xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_credit_if credit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) xchg_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) summary_rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(avg_xchg_t)
  ) avg_xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Pack the flat PHY and MAC ports
  phy_evt_t   phy_evt;
  phy_cfo_t   phy_cfo;
  tone_user_t tone_user;

  assign phy_evt = '{
          kind: evt_kind_e'(phy_evt_kind),
          tag: phy_evt_tag,
          bw: bw_e'(phy_evt_bw),
          tone_map: phy_evt_map,
          chain_field: phy_evt_chain,
          coarse: phy_evt_coarse,
          toff: phy_evt_toff,
          phase: phy_evt_phase
      };
  assign phy_cfo = '{tag: phy_cfo_tag, cfo_hz: phy_cfo_hz};
  assign tone_user = tone_user_t'(s_tone_tuser);

  assign mac_req_valid = mac_req.valid;
  assign mac_req.ready = mac_req_ready;
  assign mac_req_session = mac_req.data.session;
  assign mac_req_token = mac_req.data.token;
  assign mac_req_role = mac_req.data.role;
  assign mac_req_format = mac_req.data.format;
  assign mac_req_fu_valid = mac_req.data.fu_valid;
  assign mac_req_fu_token = mac_req.data.fu_token;
  assign mac_req_fu_t1 = mac_req.data.fu_t1;
  assign mac_req_fu_t4 = mac_req.data.fu_t4;

  // Hold the MAC event ports off until both sweeps have ended
  assign mac_txdone.valid = mac_txd_valid && !sweep_busy;
  assign mac_txd_ready = mac_txdone.ready && !sweep_busy;
  assign mac_txdone.data = '{
          session: mac_txd_session,
          token: mac_txd_token,
          tag: mac_txd_tag,
          kind: tx_kind_e'(mac_txd_kind),
          status: tx_status_e'(mac_txd_status)
      };

  assign mac_rx.valid = mac_rx_valid && !sweep_busy;
  assign mac_rx_ready = mac_rx.ready && !sweep_busy;
  assign mac_rx.data = '{
          session: mac_rx_session,
          token: mac_rx_token,
          tag: mac_rx_tag,
          kind: rx_kind_e'(mac_rx_kind),
          fu_valid: mac_rx_fu_valid,
          fu_token: mac_rx_fu_token,
          fu_ta: mac_rx_fu_ta,
          fu_tb: mac_rx_fu_tb
      };

  // Time base and frame table
  tb_cnt_evt_t tb_events;

  /* verilator lint_off PINCONNECTEMPTY */
  swr_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.tb),
      .cal_rd       (tbl_toa),
      .cal_port     (cal_win),
      .phy_evt_valid(phy_evt_valid && !sweep_busy),
      .phy_evt      (phy_evt),
      .phy_cfo_valid(phy_cfo_valid && !sweep_busy),
      .phy_cfo      (phy_cfo),
      .meas         (ftab_meas),
      .matcher      (ftab_join),
      .result       (meas_result),
      .path_release (path_release),
      .time_now     (time_now),
      .epoch_now    (epoch_now),
      .cnt_event    (tb_events)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Ingest
  ingest_cnt_evt_t ingest_events;

  // Leave the ingest's debug status open, the registers do not show it
  /* verilator lint_off PINCONNECTEMPTY */
  swr_ingest #(
      .NUM_CHAINS(NUM_CHAINS),
      .LOG2N_MAX (LOG2N_MAX),
      .BW_MAX    (BW_MAX)
  ) u_ingest (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg.ingest),
      .tone_valid   (s_tone_tvalid && !sweep_busy),
      .tone_data    (s_tone_tdata),
      .tone_user    (tone_user),
      .tone_last    (s_tone_tlast),
      .ftab         (ftab_meas),
      .map_rd       (tbl_admit),
      .win          (tone_win),
      .out          (ifft_in),
      .replay       (replay),
      .cmul         (cmul),
      .path_release (path_release),
      .abort        (meas_abort),
      .busy         (),
      .cnt_event    (ingest_events),
      .backlog_level(),
      .backlog_high (),
      .chain_valid  (),
      .chain_index  (),
      .chain_energy (),
      .chain_peak   (),
      .chain_sat    ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // IFFT
  /* verilator lint_off PINCONNECTEMPTY */
  swr_ifft #(
      .LOG2N_MAX(LOG2N_MAX)
  ) u_ifft (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(meas_abort),
      .in   (ifft_in),
      .out  (ifft_out),
      .busy ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Route detection blocks to the power unit and zoom blocks to the refinement
  assign cir_in.valid = ifft_out.valid && !ifft_out.info.zoom;
  assign cir_in.re = ifft_out.re;
  assign cir_in.im = ifft_out.im;
  assign cir_in.idx = ifft_out.idx;
  assign cir_in.last = ifft_out.last;
  assign cir_in.info = ifft_out.info;
  assign zoom_in.valid = ifft_out.valid && ifft_out.info.zoom;
  assign zoom_in.re = ifft_out.re;
  assign zoom_in.im = ifft_out.im;
  assign zoom_in.idx = ifft_out.idx;
  assign zoom_in.last = ifft_out.last;
  assign zoom_in.info = ifft_out.info;
  assign ifft_out.ready = ifft_out.info.zoom ? zoom_in.ready : cir_in.ready;

  // CIR power and first-path detector
  swr_cir_power u_cir_power (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(meas_abort),
      .cfg  (cfg.cir),
      .in   (cir_in),
      .rd   (cir_rd),
      .fine (fine)
  );

  swr_fp_detect u_fp_detect (
      .clk  (clk),
      .rst_n(rst_n),
      .abort(meas_abort),
      .cfg   (cfg.det),
      .cal_rd(tbl_detect),
      .rd   (cir_rd),
      .out  (fp_result)
  );

  // Refinement, whose release duplicates the time base's
  /* verilator lint_off PINCONNECTEMPTY */
  swr_refine u_refine (
      .clk         (clk),
      .rst_n       (rst_n),
      .abort       (meas_abort),
      .cfg         (cfg.refine),
      .cal_rd      (tbl_refine),
      .fp_in       (fp_result),
      .replay      (replay),
      .zoom_in     (zoom_in),
      .cmul        (cmul),
      .pulse_win   (pulse_win),
      .fine        (fine),
      .result      (meas_result),
      .path_release()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Scheduler
  logic avg_claim_valid;
  logic avg_claim_ready;
  logic [2:0] avg_claim_slot;
  logic avg_free_valid;
  logic [2:0] avg_free_slot;

  swr_sched #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.xchg),
      .mac_req        (mac_req),
      .xchg           (xchg),
      .credit         (credit),
      .win            (sess_win),
      .avg_claim_valid(avg_claim_valid),
      .avg_claim_ready(avg_claim_ready),
      .avg_claim_slot (avg_claim_slot),
      .avg_free_valid (avg_free_valid),
      .avg_free_slot  (avg_free_slot),
      .sweep_busy     (sched_sweep_busy)
  );

  // Matcher
  mtch_cnt_evt_t matcher_events;
  logic xrec_done_valid;
  logic avg_floor_valid;
  logic avg_floor_flag;
  // The matcher knows its records by order, so the accepted record's names go unread
  /* verilator lint_off UNUSEDSIGNAL */
  session_t xrec_done_session;
  token_t xrec_done_token;
  /* verilator lint_on UNUSEDSIGNAL */

  swr_matcher #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_matcher (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg.xchg),
      .txdone         (mac_txdone),
      .rx             (mac_rx),
      .xchg           (xchg),
      .ftab           (ftab_join),
      .rec            (xchg_rec),
      .rec_accepted   (xrec_done_valid),
      .avg            (avg_xchg),
      .avg_floor_valid(avg_floor_valid),
      .avg_floor_flag (avg_floor_flag),
      .cnt_event      (matcher_events),
      .sweep_busy     (matcher_sweep_busy)
  );

  assign sweep_busy = sched_sweep_busy || matcher_sweep_busy;

  // RTT and burst averaging
  avg_cnt_evt_t avg_events;

  if (HAS_AVG) begin : g_avg
    swr_arith_if #(
        .AW(48),
        .BW(32),
        .RW(48)
    ) avg_div (
        .clk  (clk),
        .rst_n(rst_n)
    );

    swr_divider #(
        .AW(48),
        .BW(32),
        .RW(48)
    ) u_divider (
        .clk  (clk),
        .rst_n(rst_n),
        .port (avg_div)
    );

    // Fold what the averaging unit does not read
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_div;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_div = ^{avg_div.r1, avg_div.rsp_err};

    swr_arith_if #(
        .AW(56),
        .BW(48),
        .RW(56)
    ) avg_mult (
        .clk  (clk),
        .rst_n(rst_n)
    );

    swr_rtt_avg u_rtt_avg (
        .clk            (clk),
        .rst_n          (rst_n),
        .cfg            (cfg.avg),
        .avg_claim_valid(avg_claim_valid),
        .avg_claim_ready(avg_claim_ready),
        .avg_claim_slot (avg_claim_slot),
        .avg_free_valid (avg_free_valid),
        .avg_free_slot  (avg_free_slot),
        .xchg           (xchg),
        .xchg_in        (avg_xchg),
        .div            (avg_div),
        .mult           (avg_mult),
        .summary        (summary_rec),
        .floor_valid    (avg_floor_valid),
        .floor_flag     (avg_floor_flag),
        .cnt_event      (avg_events)
    );

    swr_mult_seq #(
        .AW(56),
        .BW(48),
        .RW(56)
    ) u_mult (
        .clk  (clk),
        .rst_n(rst_n),
        .port (avg_mult)
    );
  end else begin : g_no_avg
    // Fold what only the averaging unit reads, so it is visibly unused
    /* verilator lint_off UNUSEDSIGNAL */
    logic unused_avg;
    /* verilator lint_on UNUSEDSIGNAL */
    assign unused_avg = ^{cfg.avg, avg_claim_valid, avg_free_valid, avg_free_slot, avg_xchg.valid,
        avg_xchg.data};

    assign avg_claim_ready = 1'b0;
    assign avg_claim_slot = '0;
    assign avg_xchg.ready = 1'b1;
    assign avg_floor_valid = 1'b0;
    assign avg_floor_flag = 1'b0;
    assign summary_rec.valid = 1'b0;
    assign summary_rec.data = '0;
    assign avg_events = '0;
  end

  // Host interface
  swr_host #(
      .NUM_CHAINS  (NUM_CHAINS),
      .LOG2N_MAX   (LOG2N_MAX),
      .NUM_SESSIONS(NUM_SESSIONS),
      .HAS_INIT    (HAS_INITIATOR),
      .HAS_AVG     (HAS_AVG),
      .HAS_RING    (HAS_RING)
  ) u_host (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_axil_awaddr    (s_axil_awaddr),
      .s_axil_awprot    (s_axil_awprot),
      .s_axil_awvalid   (s_axil_awvalid),
      .s_axil_awready   (s_axil_awready),
      .s_axil_wdata     (s_axil_wdata),
      .s_axil_wstrb     (s_axil_wstrb),
      .s_axil_wvalid    (s_axil_wvalid),
      .s_axil_wready    (s_axil_wready),
      .s_axil_bresp     (s_axil_bresp),
      .s_axil_bvalid    (s_axil_bvalid),
      .s_axil_bready    (s_axil_bready),
      .s_axil_araddr    (s_axil_araddr),
      .s_axil_arprot    (s_axil_arprot),
      .s_axil_arvalid   (s_axil_arvalid),
      .s_axil_arready   (s_axil_arready),
      .s_axil_rdata     (s_axil_rdata),
      .s_axil_rresp     (s_axil_rresp),
      .s_axil_rvalid    (s_axil_rvalid),
      .s_axil_rready    (s_axil_rready),
      .irq              (irq),
      .m_axi_awaddr     (m_axi_awaddr),
      .m_axi_awlen      (m_axi_awlen),
      .m_axi_awsize     (m_axi_awsize),
      .m_axi_awburst    (m_axi_awburst),
      .m_axi_awcache    (m_axi_awcache),
      .m_axi_awprot     (m_axi_awprot),
      .m_axi_awvalid    (m_axi_awvalid),
      .m_axi_awready    (m_axi_awready),
      .m_axi_wdata      (m_axi_wdata),
      .m_axi_wstrb      (m_axi_wstrb),
      .m_axi_wlast      (m_axi_wlast),
      .m_axi_wvalid     (m_axi_wvalid),
      .m_axi_wready     (m_axi_wready),
      .m_axi_bresp      (m_axi_bresp),
      .m_axi_bvalid     (m_axi_bvalid),
      .m_axi_bready     (m_axi_bready),
      .cfg              (cfg),
      .time_now         (time_now),
      .time_epoch       (epoch_now),
      .sweep_busy       (sweep_busy),
      .tb_cnt_event     (tb_events),
      .ingest_cnt_event (ingest_events),
      .match_cnt_event  (matcher_events),
      .avg_cnt_event    (avg_events),
      .sess_win         (sess_win),
      .tone_win         (tone_win),
      .pulse_win        (pulse_win),
      .cal_win          (cal_win),
      .tbl_admit        (tbl_admit),
      .tbl_toa          (tbl_toa),
      .tbl_detect       (tbl_detect),
      .tbl_refine       (tbl_refine),
      .xrec             (xchg_rec),
      .srec             (summary_rec),
      .xrec_done_valid  (xrec_done_valid),
      .xrec_done_session(xrec_done_session),
      .xrec_done_token  (xrec_done_token),
      .credit           (credit)
  );

endmodule
