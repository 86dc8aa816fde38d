// Top-level testbench wrapper, AP-full, AP-lite and latency builds

// Pick the build from the define that the suite's file list sets
`ifdef SWR_TB_LITE
`define SWR_TB_TOP tb_top_lite
`define SWR_TB_DUT swr_ftm_lite
`elsif SWR_TB_PERF
`define SWR_TB_TOP tb_top_perf
`define SWR_TB_DUT swr_ftm_full
`else
`define SWR_TB_TOP tb_top_full
`define SWR_TB_DUT swr_ftm_full
`endif

module `SWR_TB_TOP (
    input logic clk,
    input logic rst_n,
    input logic s_tone_tvalid,
    input logic [31:0] s_tone_tdata,
    input logic [10:0] s_tone_tuser,
    input logic s_tone_tlast,
    input logic phy_evt_valid,
    input logic phy_evt_kind,
    input logic [7:0] phy_evt_tag,
    input logic [1:0] phy_evt_bw,
    input logic [2:0] phy_evt_map,
    input logic [1:0] phy_evt_chain,
    input logic [15:0] phy_evt_coarse,
    input logic [15:0] phy_evt_toff,
    input logic [11:0] phy_evt_phase,
    input logic phy_cfo_valid,
    input logic [7:0] phy_cfo_tag,
    input logic [23:0] phy_cfo_hz,
    output logic mac_req_valid,
    input logic mac_req_ready,
    output logic [7:0] mac_req_session,
    output logic [7:0] mac_req_token,
    output logic mac_req_role,
    output logic [7:0] mac_req_format,
    output logic mac_req_fu_valid,
    output logic [7:0] mac_req_fu_token,
    output logic [47:0] mac_req_fu_t1,
    output logic [47:0] mac_req_fu_t4,
    input logic mac_txd_valid,
    output logic mac_txd_ready,
    input logic [7:0] mac_txd_session,
    input logic [7:0] mac_txd_token,
    input logic [7:0] mac_txd_tag,
    input logic mac_txd_kind,
    input logic [1:0] mac_txd_status,
    input logic mac_rx_valid,
    output logic mac_rx_ready,
    input logic [7:0] mac_rx_session,
    input logic [7:0] mac_rx_token,
    input logic [7:0] mac_rx_tag,
    input logic [1:0] mac_rx_kind,
    input logic mac_rx_fu_valid,
    input logic [7:0] mac_rx_fu_token,
    input logic [47:0] mac_rx_fu_ta,
    input logic [47:0] mac_rx_fu_tb,
    input logic [15:0] s_axil_awaddr,
    input logic [2:0] s_axil_awprot,
    input logic s_axil_awvalid,
    output logic s_axil_awready,
    input logic [31:0] s_axil_wdata,
    input logic [3:0] s_axil_wstrb,
    input logic s_axil_wvalid,
    output logic s_axil_wready,
    output logic [1:0] s_axil_bresp,
    output logic s_axil_bvalid,
    input logic s_axil_bready,
    input logic [15:0] s_axil_araddr,
    input logic [2:0] s_axil_arprot,
    input logic s_axil_arvalid,
    output logic s_axil_arready,
    output logic [31:0] s_axil_rdata,
    output logic [1:0] s_axil_rresp,
    output logic s_axil_rvalid,
    input logic s_axil_rready,
`ifndef SWR_TB_LITE
    output logic [63:0] m_axi_awaddr,
    output logic [7:0] m_axi_awlen,
    output logic [2:0] m_axi_awsize,
    output logic [1:0] m_axi_awburst,
    output logic [3:0] m_axi_awcache,
    output logic [2:0] m_axi_awprot,
    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [127:0] m_axi_wdata,
    output logic [15:0] m_axi_wstrb,
    output logic m_axi_wlast,
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic [1:0] m_axi_bresp,
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    output logic m_axi_awid,
    /* verilator lint_off UNUSEDSIGNAL */  // the memory model drives an ID the master ignores
    input logic m_axi_bid,
    /* verilator lint_on UNUSEDSIGNAL */
`ifdef SWR_TB_PERF
    output logic probe_result_fire,
    output logic [7:0] probe_result_tag,
    output logic probe_result_valid,
    output logic probe_record_fire,
    output logic [255:0] probe_record_data,
`endif
`endif
    output logic irq
);

`ifndef SWR_TB_LITE
  // The memory model needs ID signals, which the ring master does not have
  assign m_axi_awid = 1'b0;
`endif

`ifdef SWR_TB_PERF
  // Tap the result handshake into the time base and the exchange record
  // handshake into the host, for cycle counts only
  assign probe_result_fire = dut.u_core.meas_result.valid && dut.u_core.meas_result.ready;
  assign probe_result_tag = dut.u_core.meas_result.data.tag;
  assign probe_result_valid = dut.u_core.meas_result.data.valid;
  assign probe_record_fire = dut.u_core.xchg_rec.valid && dut.u_core.xchg_rec.ready;
  assign probe_record_data = dut.u_core.xchg_rec.data;
`endif

  `SWR_TB_DUT dut (
      .clk(clk),
      .rst_n(rst_n),
      .s_tone_tvalid(s_tone_tvalid),
      .s_tone_tdata(s_tone_tdata),
      .s_tone_tuser(s_tone_tuser),
      .s_tone_tlast(s_tone_tlast),
      .phy_evt_valid(phy_evt_valid),
      .phy_evt_kind(phy_evt_kind),
      .phy_evt_tag(phy_evt_tag),
      .phy_evt_bw(phy_evt_bw),
      .phy_evt_map(phy_evt_map),
      .phy_evt_chain(phy_evt_chain),
      .phy_evt_coarse(phy_evt_coarse),
      .phy_evt_toff(phy_evt_toff),
      .phy_evt_phase(phy_evt_phase),
      .phy_cfo_valid(phy_cfo_valid),
      .phy_cfo_tag(phy_cfo_tag),
      .phy_cfo_hz(phy_cfo_hz),
      .mac_req_valid(mac_req_valid),
      .mac_req_ready(mac_req_ready),
      .mac_req_session(mac_req_session),
      .mac_req_token(mac_req_token),
      .mac_req_role(mac_req_role),
      .mac_req_format(mac_req_format),
      .mac_req_fu_valid(mac_req_fu_valid),
      .mac_req_fu_token(mac_req_fu_token),
      .mac_req_fu_t1(mac_req_fu_t1),
      .mac_req_fu_t4(mac_req_fu_t4),
      .mac_txd_valid(mac_txd_valid),
      .mac_txd_ready(mac_txd_ready),
      .mac_txd_session(mac_txd_session),
      .mac_txd_token(mac_txd_token),
      .mac_txd_tag(mac_txd_tag),
      .mac_txd_kind(mac_txd_kind),
      .mac_txd_status(mac_txd_status),
      .mac_rx_valid(mac_rx_valid),
      .mac_rx_ready(mac_rx_ready),
      .mac_rx_session(mac_rx_session),
      .mac_rx_token(mac_rx_token),
      .mac_rx_tag(mac_rx_tag),
      .mac_rx_kind(mac_rx_kind),
      .mac_rx_fu_valid(mac_rx_fu_valid),
      .mac_rx_fu_token(mac_rx_fu_token),
      .mac_rx_fu_ta(mac_rx_fu_ta),
      .mac_rx_fu_tb(mac_rx_fu_tb),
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
`ifndef SWR_TB_LITE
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
`endif
      .irq(irq)
  );

endmodule
