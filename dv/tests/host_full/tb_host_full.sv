// Host interface testbench wrapper, AP-full and AP-lite builds

// Pick the build from the define that the AP-lite file list sets
`ifdef SWR_TB_LITE
`define SWR_TB_TOP tb_host_lite
`define SWR_TB_FULL 1'b0
`else
`define SWR_TB_TOP tb_host_full
`define SWR_TB_FULL 1'b1
`endif

module `SWR_TB_TOP
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = `SWR_TB_FULL ? 4 : 2,
    parameter int unsigned LOG2N_MAX = `SWR_TB_FULL ? 11 : 10,
    parameter int unsigned NUM_SESSIONS = `SWR_TB_FULL ? 256 : 64,
    parameter bit HAS_INIT = `SWR_TB_FULL,
    parameter bit HAS_AVG = `SWR_TB_FULL,
    parameter bit HAS_RING = `SWR_TB_FULL,
    localparam int unsigned UNIT_EVENT_W = $bits(
        tb_cnt_evt_t
    ) + $bits(
        ingest_cnt_evt_t
    ) + $bits(
        mtch_cnt_evt_t
    ) + $bits(
        avg_cnt_evt_t
    )
) (
    input logic clk,
    input logic rst_n,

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

    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic [  3:0] m_axi_awid,
    output logic         m_axi_awvalid,
    input  logic         m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    input  logic         m_axi_wready,
    input  logic [  1:0] m_axi_bresp,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [  3:0] m_axi_bid,      // the ring master uses one ID
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic         m_axi_bvalid,
    output logic         m_axi_bready,

    input logic [TS_W-1:0] time_now,
    input logic [EPOCH_W-1:0] time_epoch,
    input logic sweep_busy,
    // Unit counter events: time base, ingest, matcher and averaging, in that order from the top
    input logic [UNIT_EVENT_W-1:0] unit_events,

    output logic        sess_req,
    output logic [ 1:0] sess_op,
    output logic [15:0] sess_addr,
    output logic [31:0] sess_wdata,
    input  logic        sess_ack,
    input  logic [31:0] sess_rdata,
    input  logic        sess_err,
    output logic        tone_req,
    output logic [ 1:0] tone_op,
    output logic [15:0] tone_addr,
    output logic [31:0] tone_wdata,
    input  logic        tone_ack,
    input  logic [31:0] tone_rdata,
    input  logic        tone_err,
    output logic        pulse_req,
    output logic [ 1:0] pulse_op,
    output logic [15:0] pulse_addr,
    output logic [31:0] pulse_wdata,
    input  logic        pulse_ack,
    input  logic [31:0] pulse_rdata,
    input  logic        pulse_err,

    // TX calibration port, and a hold on its row accesses as TX events would cause
    input  logic                           cal_busy,
    output logic                           cal_req,
    output logic                           cal_ack,
    output logic                           cal_write,
    output logic [$clog2(CAL_ENTRIES)-1:0] cal_index,
    output logic [              CAL_W-1:0] cal_wdata,
    output logic [                    1:0] cal_wstrb,

    // Table read ports, admission, arrival time, detector and refinement in that order
    input  logic [3:0]             tbl_req,
    input  logic [3:0][TBL_AW-1:0] tbl_index,
    output logic [3:0]             tbl_gnt,
    output logic [3:0]             tbl_rvalid,
    output logic [3:0][TBL_DW-1:0] tbl_rdata,

    input  logic             xrec_valid,
    output logic             xrec_ready,
    input  logic [REC_W-1:0] xrec_data,
    input  logic             srec_valid,
    output logic             srec_ready,
    input  logic [REC_W-1:0] srec_data,
    output logic             xrec_done_valid,
    output logic [      7:0] xrec_done_session,
    output logic [      7:0] xrec_done_token,

    output logic [11:0] space,
    input  logic        reserve_valid,
    input  logic [ 5:0] reserve_count,
    input  logic        unreserve_valid,
    input  logic [ 5:0] unreserve_count,

    output logic [ 15:0] cfg_incr_int,
    output logic [ 31:0] cfg_incr_frac,
    output logic [ 31:0] cfg_rate_trim,
    output logic         cfg_phase_stb,
    output logic [ 31:0] cfg_phase_ps,
    output logic         cfg_load_stb,
    output logic [ 47:0] cfg_load_value,
    output logic [255:0] cfg_tx_cal,
    output logic         cfg_ingest_enable,
    output logic         cfg_refine_enable,
    output logic         cfg_xchg_enable,
    output logic [ 15:0] cfg_gap_limit,
    output logic [ 14:0] cfg_cir,
    output logic [ 24:0] cfg_refine,
    output logic [ 19:0] cfg_tick,
    output logic [ 23:0] cfg_xchg_timeout,
    output logic [ 23:0] cfg_report_timeout,
    output logic [  7:0] cfg_trim_frac,
    output logic [ 31:0] cfg_carrier_recip,
    output logic         cfg_rtt_floor_en,
    output logic [ 31:0] cfg_rtt_floor,

    output logic [$bits(det_cfg_t)-1:0] cfg_det
);

  core_cfg_t cfg;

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
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) xrec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) srec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_credit_if credit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cal_if cal_win (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if tbl_port[4] (
      .clk  (clk),
      .rst_n(rst_n)
  );

  for (genvar port = 0; port < 4; port++) begin : g_tbl
    assign tbl_port[port].req = tbl_req[port];
    assign tbl_port[port].index = tbl_index[port];
    assign tbl_gnt[port] = tbl_port[port].gnt;
    assign tbl_rvalid[port] = tbl_port[port].rvalid;
    assign tbl_rdata[port] = tbl_port[port].rdata;
  end

  // TX calibration table behind its port, as the time base keeps it, with every row access
  // granted at once unless held off
  logic cal_read_req;
  logic cal_read_grant;
  logic cal_write_grant;
  logic [$clog2(CAL_ENTRIES)-1:0] cal_read_index;
  logic [CAL_W-1:0] cal_read_data;
  logic cal_write_req;
  logic [$clog2(CAL_ENTRIES)-1:0] cal_write_index;
  logic [CAL_W-1:0] cal_write_data;
  logic [CAL_ENTRIES-1:0] cal_written;
  logic [CAL_ENTRIES-1:0][CAL_W-1:0] cal_rows;

  swr_timebase_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .port       (cal_win.store),
      .read_req   (cal_read_req),
      .read_index (cal_read_index),
      .read_grant (cal_read_grant),
      .read_data  (cal_read_data),
      .write_req  (cal_write_req),
      .write_index(cal_write_index),
      .write_data (cal_write_data),
      .write_grant(cal_write_grant),
      .written    (cal_written)
  );

  assign cal_read_grant  = cal_read_req && !cal_busy;
  assign cal_write_grant = cal_write_req && !cal_busy;

  always_ff @(posedge clk) begin
    if (cal_read_grant) begin
      cal_read_data <= cal_rows[cal_read_index];
    end
    if (cal_write_grant) begin
      cal_rows[cal_write_index] <= cal_write_data;
    end
  end

  // Flatten the unit-side ports
  assign cal_req = cal_win.req;
  assign cal_ack = cal_win.ack;
  assign cal_write = cal_win.write;
  assign cal_index = cal_win.index;
  assign cal_wdata = cal_win.wdata;
  assign cal_wstrb = cal_win.wstrb;
  assign sess_req = sess_win.req;
  assign sess_op = sess_win.op;
  assign sess_addr = sess_win.addr;
  assign sess_wdata = sess_win.wdata;
  assign sess_win.ack = sess_ack;
  assign sess_win.rdata = sess_rdata;
  assign sess_win.err = sess_err;
  assign tone_req = tone_win.req;
  assign tone_op = tone_win.op;
  assign tone_addr = tone_win.addr;
  assign tone_wdata = tone_win.wdata;
  assign tone_win.ack = tone_ack;
  assign tone_win.rdata = tone_rdata;
  assign tone_win.err = tone_err;
  assign pulse_req = pulse_win.req;
  assign pulse_op = pulse_win.op;
  assign pulse_addr = pulse_win.addr;
  assign pulse_wdata = pulse_win.wdata;
  assign pulse_win.ack = pulse_ack;
  assign pulse_win.rdata = pulse_rdata;
  assign pulse_win.err = pulse_err;
  assign xrec.valid = xrec_valid;
  assign xrec.data = xrec_data;
  assign xrec_ready = xrec.ready;
  assign srec.valid = srec_valid;
  assign srec.data = srec_data;
  assign srec_ready = srec.ready;
  assign space = credit.space;
  assign credit.reserve_valid = reserve_valid;
  assign credit.reserve_count = reserve_count;
  assign credit.unreserve_valid = unreserve_valid;
  assign credit.unreserve_count = unreserve_count;
  assign m_axi_awid = '0;

  // Expose the configuration fields the tests check
  assign cfg_incr_int = cfg.tb.incr_int;
  assign cfg_incr_frac = cfg.tb.incr_frac;
  assign cfg_rate_trim = cfg.tb.rate_trim;
  assign cfg_phase_stb = cfg.tb.phase_trim_stb;
  assign cfg_phase_ps = cfg.tb.phase_trim_ps;
  assign cfg_load_stb = cfg.tb.load_stb;
  assign cfg_load_value = cfg.tb.load_value;
  always_comb begin
    for (int entry = 0; entry < CAL_ENTRIES; entry++) begin
      cfg_tx_cal[entry*CAL_W+:CAL_W] = cal_written[entry] ? cal_rows[entry] : '0;
    end
  end
  assign cfg_ingest_enable = cfg.ingest.enable;
  assign cfg_refine_enable = cfg.refine.enable;
  assign cfg_xchg_enable = cfg.xchg.enable;
  assign cfg_gap_limit = cfg.ingest.gap_limit;
  assign cfg_cir = cfg.cir;
  assign cfg_det = cfg.det;
  assign cfg_refine = cfg.refine;
  assign cfg_tick = cfg.xchg.tick_cycles;
  assign cfg_xchg_timeout = cfg.xchg.xchg_timeout;
  assign cfg_report_timeout = cfg.xchg.report_timeout;
  assign cfg_trim_frac = cfg.avg.trim_frac;
  assign cfg_carrier_recip = cfg.avg.carrier_recip;
  assign cfg_rtt_floor_en = cfg.avg.rtt_floor_en;
  assign cfg_rtt_floor = cfg.avg.rtt_floor;

  swr_host #(
      .NUM_CHAINS  (NUM_CHAINS),
      .LOG2N_MAX   (LOG2N_MAX),
      .NUM_SESSIONS(NUM_SESSIONS),
      .HAS_INIT    (HAS_INIT),
      .HAS_AVG     (HAS_AVG),
      .HAS_RING    (HAS_RING)
  ) u_host (
      .clk(clk),
      .rst_n(rst_n),
      .s_axil_awaddr(s_axil_awaddr),
      .s_axil_awprot(s_axil_awprot),
      .s_axil_awvalid(s_axil_awvalid),
      .s_axil_awready(s_axil_awready),
      .s_axil_wdata(s_axil_wdata),
      .s_axil_wstrb(s_axil_wstrb),
      .s_axil_wvalid(s_axil_wvalid),
      .s_axil_wready(s_axil_wready),
      .s_axil_bresp(s_axil_bresp),
      .s_axil_bvalid(s_axil_bvalid),
      .s_axil_bready(s_axil_bready),
      .s_axil_araddr(s_axil_araddr),
      .s_axil_arprot(s_axil_arprot),
      .s_axil_arvalid(s_axil_arvalid),
      .s_axil_arready(s_axil_arready),
      .s_axil_rdata(s_axil_rdata),
      .s_axil_rresp(s_axil_rresp),
      .s_axil_rvalid(s_axil_rvalid),
      .s_axil_rready(s_axil_rready),
      .irq(irq),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_bresp(m_axi_bresp),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .cfg(cfg),
      .time_now(time_now),
      .time_epoch(time_epoch),
      .sweep_busy(sweep_busy),
      .tb_cnt_event(unit_events[UNIT_EVENT_W-1-:$bits(tb_cnt_evt_t)]),
      .ingest_cnt_event(unit_events[$bits(
          mtch_cnt_evt_t
      )+$bits(
          avg_cnt_evt_t
      )+:$bits(
          ingest_cnt_evt_t
      )]),
      .match_cnt_event(unit_events[$bits(avg_cnt_evt_t)+:$bits(mtch_cnt_evt_t)]),
      .avg_cnt_event(unit_events[0+:$bits(avg_cnt_evt_t)]),
      .sess_win(sess_win),
      .tone_win(tone_win),
      .pulse_win(pulse_win),
      .cal_win(cal_win.host),
      .tbl_admit(tbl_port[0]),
      .tbl_toa(tbl_port[1]),
      .tbl_detect(tbl_port[2]),
      .tbl_refine(tbl_port[3]),
      .xrec(xrec),
      .srec(srec),
      .xrec_done_valid(xrec_done_valid),
      .xrec_done_session(xrec_done_session),
      .xrec_done_token(xrec_done_token),
      .credit(credit)
  );

endmodule

`undef SWR_TB_TOP
`undef SWR_TB_FULL
