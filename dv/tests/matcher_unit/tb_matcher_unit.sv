// Matcher test wrapper, full and responder-only builds

// Pick the build from the define that the responder-only file list sets
`ifdef SWR_TB_LITE
`define SWR_TB_TOP tb_matcher_lite
`define SWR_TB_FULL 1'b0
`else
`define SWR_TB_TOP tb_matcher_unit
`define SWR_TB_FULL 1'b1
`endif

module `SWR_TB_TOP
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = `SWR_TB_FULL ? 16 : 64,
    parameter bit HAS_INITIATOR = `SWR_TB_FULL
) (
    input logic clk,
    input logic rst_n,
    input logic [23:0] xchg_timeout,
    input logic [23:0] report_timeout,

    input  logic       txd_valid,
    output logic       txd_ready,
    input  logic [7:0] txd_session,
    input  logic [7:0] txd_token,
    input  logic [7:0] txd_tag,
    input  logic       txd_kind,
    input  logic [1:0] txd_status,

    input  logic        rx_valid,
    output logic        rx_ready,
    input  logic [ 7:0] rx_session,
    input  logic [ 7:0] rx_token,
    input  logic [ 7:0] rx_tag,
    input  logic [ 1:0] rx_kind,
    input  logic        rx_fu_valid,
    input  logic [ 7:0] rx_fu_token,
    input  logic [47:0] rx_fu_ta,
    input  logic [47:0] rx_fu_tb,

    input logic        open_valid,
    input logic [ 7:0] open_session,
    input logic [ 3:0] open_gen,
    input logic [ 7:0] open_token,
    input logic        open_role,
    input logic        open_retry,
    input logic [ 3:0] open_retries_left,
    input logic [15:0] open_burst_seq,
    input logic [ 5:0] open_exchanges,
    input logic [ 2:0] open_avg_slot,

    output logic        out_valid,
    input  logic        out_ready,
    output logic [ 7:0] out_session,
    output logic [ 3:0] out_gen,
    output logic [ 7:0] out_token,
    output logic [ 1:0] out_kind,
    output logic        out_fu_valid,
    output logic [47:0] out_fu_t1,
    output logic [47:0] out_fu_t4,

    input  logic       close_valid,
    output logic       close_ready,
    input  logic [7:0] close_session,
    input  logic       abort_valid,
    output logic       abort_ready,
    input  logic [7:0] abort_session,
    output logic       credit_valid,
    output logic [1:0] credit_count,
    output logic [5:0] credit_records,

    output logic        join_req_valid,
    input  logic        join_req_ready,
    output logic [ 1:0] join_req_op,
    output logic [ 7:0] join_req_tag,
    output logic [ 3:0] join_req_slot,
    input  logic        join_rsp_valid,
    output logic        join_rsp_ready,
    input  logic [ 3:0] join_rsp_slot,
    input  logic [ 7:0] join_rsp_tag,
    input  logic [ 3:0] join_rsp_status,
    input  logic [47:0] join_rsp_stamp,
    input  logic [ 3:0] join_rsp_epoch,
    input  logic [23:0] join_rsp_cfo,
    input  logic [ 7:0] join_rsp_snr,
    input  logic [ 7:0] join_rsp_los,
    input  logic [ 1:0] join_rsp_chain,
    input  logic [ 3:0] join_rsp_integrity,

    output logic         rec_valid,
    input  logic         rec_ready,
    output logic [255:0] rec_data,
    input  logic         rec_accepted,
    output logic         avg_valid,
    input  logic         avg_ready,
    output logic [$bits(avg_xchg_t)-1:0] avg_data,
    input  logic         avg_floor_valid,
    input  logic         avg_floor_flag,

    output logic [95:0] counters,
    output logic        sweep_busy
);

  xchg_cfg_t cfg;
  mtch_cnt_evt_t cnt_event;

  // Discard and error counts as the host keeps them, 16 bits saturating
  typedef struct packed {
    logic [15:0] duplicate;
    logic [15:0] stale;
    logic [15:0] out_of_order;
    logic [15:0] no_burst;
    logic [15:0] join_unmatched;
    logic [15:0] protocol;
  } count_t;

  count_t count_value;
  join_rsp_t rsp;

  swr_vr_if #(
      .T(mac_txdone_t)
  ) txdone (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(mac_rx_t)
  ) rx (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) rec (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(avg_xchg_t)
  ) avg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_xchg_if xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_ftab_join_if ftab (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Configuration
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.xchg_timeout = xchg_timeout;
    cfg.report_timeout = report_timeout;
  end

  // MAC events
  assign txdone.valid = txd_valid;
  assign txdone.data.session = txd_session;
  assign txdone.data.token = txd_token;
  assign txdone.data.tag = txd_tag;
  assign txdone.data.kind = tx_kind_e'(txd_kind);
  assign txdone.data.status = tx_status_e'(txd_status);
  assign txd_ready = txdone.ready;

  assign rx.valid = rx_valid;
  assign rx.data.session = rx_session;
  assign rx.data.token = rx_token;
  assign rx.data.tag = rx_tag;
  assign rx.data.kind = rx_kind_e'(rx_kind);
  assign rx.data.fu_valid = rx_fu_valid;
  assign rx.data.fu_token = rx_fu_token;
  assign rx.data.fu_ta = rx_fu_ta;
  assign rx.data.fu_tb = rx_fu_tb;
  assign rx_ready = rx.ready;

  // Scheduler side
  assign xchg.open_valid = open_valid;
  assign xchg.open_session = open_session;
  assign xchg.open_gen = open_gen;
  assign xchg.open_token = open_token;
  assign xchg.open_role = role_e'(open_role);
  assign xchg.open_retry = open_retry;
  assign xchg.open_retries_left = open_retries_left;
  assign xchg.open_burst_seq = open_burst_seq;
  assign xchg.open_exchanges = open_exchanges;
  assign xchg.open_avg_slot = open_avg_slot;
  assign out_valid = xchg.out_valid;
  assign xchg.out_ready = out_ready;
  assign out_session = xchg.out_session;
  assign out_gen = xchg.out_gen;
  assign out_token = xchg.out_token;
  assign out_kind = xchg.out_kind;
  assign out_fu_valid = xchg.out_fu_valid;
  assign out_fu_t1 = xchg.out_fu_t1;
  assign out_fu_t4 = xchg.out_fu_t4;
  assign xchg.close_valid = close_valid;
  assign xchg.close_session = close_session;
  assign close_ready = xchg.close_ready;
  assign xchg.abort_valid = abort_valid;
  assign xchg.abort_session = abort_session;
  assign abort_ready = xchg.abort_ready;
  assign credit_valid = xchg.credit_valid;
  assign credit_count = xchg.credit_count;
  assign credit_records = xchg.credit_records;

  // Frame table side
  assign join_req_valid = ftab.req_valid;
  assign ftab.req_ready = join_req_ready;
  assign join_req_op = ftab.req_op;
  assign join_req_tag = ftab.req_tag;
  assign join_req_slot = ftab.req_slot;
  always_comb begin
    rsp = '0;
    rsp.slot = join_rsp_slot;
    rsp.tag = join_rsp_tag;
    rsp.status = meas_status_e'(join_rsp_status);
    rsp.stamp = join_rsp_stamp;
    rsp.epoch = join_rsp_epoch;
    rsp.cfo_hz = join_rsp_cfo;
    rsp.snr = join_rsp_snr;
    rsp.los_ratio = join_rsp_los;
    rsp.chain = join_rsp_chain;
    rsp.integrity = join_rsp_integrity;
  end
  assign ftab.rsp_valid = join_rsp_valid;
  assign ftab.rsp = rsp;
  assign join_rsp_ready = ftab.rsp_ready;

  // Host and averaging side
  assign rec_valid = rec.valid;
  assign rec.ready = rec_ready;
  assign rec_data = rec.data;
  assign avg_valid = avg.valid;
  assign avg.ready = avg_ready;
  assign avg_data = avg.data;
  assign counters = count_value;

  function automatic logic [15:0] saturate(logic [15:0] value, logic step);
    return (value == 16'hffff) ? value : value + 16'(step);
  endfunction

  // Count the matcher's events
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_value <= '0;
    end else begin
      count_value.duplicate <= saturate(count_value.duplicate, cnt_event.duplicate);
      count_value.stale <= saturate(count_value.stale, cnt_event.stale);
      count_value.out_of_order <= saturate(count_value.out_of_order, cnt_event.out_of_order);
      count_value.no_burst <= saturate(count_value.no_burst, cnt_event.no_burst);
      count_value.join_unmatched <= saturate(count_value.join_unmatched, cnt_event.join_unmatched);
      count_value.protocol <= saturate(count_value.protocol, cnt_event.protocol);
    end
  end

  swr_matcher #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .txdone         (txdone),
      .rx             (rx),
      .xchg           (xchg),
      .ftab           (ftab),
      .rec            (rec),
      .rec_accepted   (rec_accepted),
      .avg            (avg),
      .avg_floor_valid(avg_floor_valid),
      .avg_floor_flag (avg_floor_flag),
      .cnt_event      (cnt_event),
      .sweep_busy     (sweep_busy)
  );

endmodule
