// Host interface checker

module swr_host_chk
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_reg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    input logic              s_axil_awready,
    input logic              s_axil_wready,
    input logic              s_axil_arready,
    input logic              s_axil_bvalid,
    input logic              s_axil_bready,
    input logic [       1:0] s_axil_bresp,
    input logic              s_axil_rvalid,
    input logic              s_axil_rready,
    input logic [       1:0] s_axil_rresp,
    input logic [DATA_W-1:0] s_axil_rdata,

    // AXI4 ring master
    input logic         m_axi_awvalid,
    input logic         m_axi_awready,
    input logic [ 63:0] m_axi_awaddr,
    input logic         m_axi_wvalid,
    input logic         m_axi_wready,
    input logic [127:0] m_axi_wdata,
    input logic         m_axi_wlast,
    input logic         ring_error,
    input logic         ring_error_rsp,

    // Windows
    input logic        sweep_busy,
    input logic [ 2:0] win_req,
    input logic [ 2:0] win_ack,
    input logic [ 1:0] win_op,
    input logic [15:0] win_addr,
    input logic [31:0] win_wdata,

    // Calibration window and the host's own table request
    input logic                           cal_req,
    input logic                           cal_ack,
    input logic                           cal_write,
    input logic [$clog2(CAL_ENTRIES)-1:0] cal_index,
    input logic [              CAL_W-1:0] cal_wdata,
    input logic [                    1:0] cal_wstrb,
    input logic                           table_req,
    input logic                           table_ack,
    input logic                           table_write,
    input logic [             TBL_AW-1:0] table_index,
    input logic [             TBL_DW-1:0] table_wdata,
    input logic [             TBL_DW-1:0] table_wmask,

    // Table read ports, admission first
    input logic [3:0] tbl_gnt,
    input logic [3:0] tbl_rvalid,

    // Records and result space
    input logic         xrec_valid,
    input logic         xrec_ready,
    input logic [255:0] xrec_data,
    input logic         srec_valid,
    input logic         srec_ready,
    input logic [255:0] srec_data,
    input logic         rec_push,
    input logic [ 16:0] reserved,
    input logic         reserve_valid,
    input logic [  5:0] reserve_count,
    input logic [ 11:0] space,

    // Result FIFO
    input logic fifo_pop,
    input logic fifo_out_valid,

    // Interrupt
    input logic                  irq,
    input logic [IRQ_CAUSES-1:0] irq_status,
    input logic [IRQ_CAUSES-1:0] irq_enable,
    input logic [IRQ_CAUSES-1:0] irq_set,

    // Counter reads
    input logic counter_read,
    input logic reg_read
);

  // Nothing is accepted while in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready && !s_axil_arready)
  else $error("host: AXI4-Lite ready during reset");

  assert property (@(posedge clk) !rst_n |-> !xrec_ready && !srec_ready && space == '0)
  else $error("host: record port ready or space offered during reset");

  // Nothing is offered while in reset
  assert property (@(posedge clk) !rst_n |-> !s_axil_bvalid && !s_axil_rvalid)
  else $error("host: AXI4-Lite response valid during reset");

  assert property (@(posedge clk) !rst_n |-> !m_axi_awvalid && !m_axi_wvalid)
  else $error("host: ring address or data valid during reset");

  assert property (@(posedge clk) !rst_n |-> win_req == '0 && !cal_req)
  else $error("host: window request during reset");

  assert property (@(posedge clk) !rst_n |-> tbl_gnt == '0 && tbl_rvalid == '0)
  else $error("host: table grant or read data during reset");

  // Responses hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_bvalid && !s_axil_bready |=> s_axil_bvalid && $stable(
      s_axil_bresp
  ))
  else $error("host: write response dropped or changed before BREADY");

  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && !s_axil_rready |=> s_axil_rvalid && $stable(
      s_axil_rresp
  ) && $stable(
      s_axil_rdata
  ))
  else $error("host: read data dropped or changed before RREADY");

  // Ring bursts hold until taken
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ))
  else $error("host: ring address dropped or changed before AWREADY");

  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else $error("host: ring data dropped or changed before WREADY");

  // An error response stops new bursts from its own cycle until the error is cleared
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !$past(
      m_axi_awvalid
  ) |-> !$past(
      ring_error || ring_error_rsp
  ))
  else $error("host: ring burst started after an error response");

  // Window requests: one at a time, held until acknowledged, none during the sweep
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(win_req))
  else $error("host: more than one window request");

  assert property (@(posedge clk) disable iff (!rst_n)
      (win_req & ~win_ack) != '0 |=> win_req == $past(
      win_req
  ) && $stable(
      win_op
  ) && $stable(
      win_addr
  ) && $stable(
      win_wdata
  ))
  else $error("host: window request dropped or changed before its acknowledgment");

  assert property (@(posedge clk) disable iff (!rst_n) (win_req & ~$past(
      win_req
  )) != '0 |-> !$past(
      sweep_busy
  ))
  else $error("host: window request raised during the initialization sweep");

  // Calibration and table requests hold every field until acknowledged, reads included
  assert property (@(posedge clk) disable iff (!rst_n) cal_req && !cal_ack |=> cal_req && $stable(
      {cal_write, cal_index, cal_wdata, cal_wstrb}
  ))
  else $error("host: TX calibration request dropped or changed before its acknowledgment");

  assert property (@(posedge clk) disable iff (!rst_n)
      table_req && !table_ack |=> table_req && $stable(
      {table_write, table_index, table_wdata, table_wmask}
  ))
  else $error("host: table request dropped or changed before its acknowledgment");

  // Record sources keep their offer
  assert property (@(posedge clk) disable iff (!rst_n)
      xrec_valid && !xrec_ready |=> xrec_valid && $stable(
      xrec_data
  ))
  else $error("host: exchange record withdrawn before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      srec_valid && !srec_ready |=> srec_valid && $stable(
      srec_data
  ))
  else $error("host: burst summary withdrawn before it was accepted");

  assert property (@(posedge clk) disable iff (!rst_n)
      !(xrec_valid && xrec_ready && srec_valid && srec_ready))
  else $error("host: two records accepted in one cycle");

  // Reservations cover every record and never exceed the space offered
  assert property (@(posedge clk) disable iff (!rst_n) rec_push |-> reserved != '0 || reserve_valid)
  else $error("host: record accepted without a reservation");

  assert property (@(posedge clk) disable iff (!rst_n)
      reserve_valid |-> 12'(reserve_count) <= space)
  else $error("host: reservation larger than the space offered");

  // FIFO words are popped only when present
  assert property (@(posedge clk) disable iff (!rst_n) fifo_pop |-> fifo_out_valid)
  else $error("host: result FIFO popped while empty");

  // Interrupt follows its causes. The reset is sampled here rather than used as a disable, so
  // that a reset of a single cycle, released just after its edge, is still seen.
  assert property (@(posedge clk) rst_n |-> irq == |(irq_status & irq_enable))
  else $error("host: irq does not match the enabled causes");

  // A cause set in the cycle it is cleared stays set
  logic [IRQ_CAUSES-1:0] irq_set_q;

  always_ff @(posedge clk) begin
    irq_set_q <= rst_n ? irq_set : '0;
  end

  assert property (@(posedge clk) disable iff (!rst_n) (irq_status & irq_set_q) == irq_set_q)
  else $error("host: interrupt cause lost");

  // The integrity cause follows every accepted exchange record with a cause, and nothing else
  xchg_rec_t xrec;

  assign xrec = xchg_rec_t'(xrec_data);

  assert property (@(posedge clk) disable iff (!rst_n)
      irq_set[IRQ_INTEGRITY_BIT] == (xrec_valid && xrec_ready && xrec.integrity != '0))
  else $error("host: integrity cause does not match the accepted record");

  cover property (@(posedge clk) disable iff (!rst_n) irq_set[IRQ_INTEGRITY_BIT]);

  cover property (@(posedge clk) disable iff (!rst_n)
      irq_set[IRQ_INTEGRITY_BIT] && irq_status[IRQ_INTEGRITY_BIT]);

  // A counter read completes in the cycle after it reads the file
  assert property (@(posedge clk) disable iff (!rst_n) counter_read |-> reg_read)
  else $error("host: counter read did not complete after its file read");

endmodule

bind swr_host swr_host_chk u_host_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_arready(s_axil_arready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_bready (s_axil_bready),
    .s_axil_bresp  (s_axil_bresp),
    .s_axil_rvalid (s_axil_rvalid),
    .s_axil_rready (s_axil_rready),
    .s_axil_rresp  (s_axil_rresp),
    .s_axil_rdata  (s_axil_rdata),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wlast   (m_axi_wlast),
    .ring_error    (ring_error),
    .ring_error_rsp(ring_error_rsp),
    .sweep_busy    (sweep_busy),
    .win_req       ({pulse_win.req, tone_win.req, sess_win.req}),
    .win_ack       ({pulse_win.ack, tone_win.ack, sess_win.ack}),
    .win_op        (win_op),
    .win_addr      (win_addr),
    .win_wdata     (win_wdata),
    .cal_req       (cal_win.req),
    .cal_ack       (cal_win.ack),
    .cal_write     (cal_win.write),
    .cal_index     (cal_win.index),
    .cal_wdata     (cal_win.wdata),
    .cal_wstrb     (cal_win.wstrb),
    .table_req     (u_table.host_req),
    .table_ack     (u_table.host_ack),
    .table_write   (u_table.host_write),
    .table_index   (u_table.host_index),
    .table_wdata   (u_table.host_wdata),
    .table_wmask   (u_table.host_wmask),
    .tbl_gnt       ({tbl_refine.gnt, tbl_detect.gnt, tbl_toa.gnt, tbl_admit.gnt}),
    .tbl_rvalid    ({tbl_refine.rvalid, tbl_detect.rvalid, tbl_toa.rvalid, tbl_admit.rvalid}),
    .xrec_valid    (xrec.valid),
    .xrec_ready    (xrec.ready),
    .xrec_data     (xrec.data),
    .srec_valid    (srec.valid),
    .srec_ready    (srec.ready),
    .srec_data     (srec.data),
    .rec_push      (rec_push),
    .reserved      (reserved),
    .reserve_valid (credit.reserve_valid),
    .reserve_count (credit.reserve_count),
    .space         (space),
    .fifo_pop      (fifo_pop),
    .fifo_out_valid(fifo_out_valid),
    .irq           (irq),
    .irq_status    (u_regs.irq_status_q),
    .irq_enable    (u_regs.irq_enable),
    .irq_set       (u_regs.irq_set),
    .counter_read  (u_regs.counter_read_q),
    .reg_read      (rd_reg)
);
