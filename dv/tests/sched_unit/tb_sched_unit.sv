// Scheduler test wrapper, AP-full and AP-lite builds

// Pick the build from the define that the AP-lite file list sets
`ifdef SWR_TB_LITE
`define SWR_TB_TOP tb_sched_lite
`define SWR_TB_FULL 1'b0
`else
`define SWR_TB_TOP tb_sched_unit
`define SWR_TB_FULL 1'b1
`endif

module `SWR_TB_TOP
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = `SWR_TB_FULL ? 256 : 64,
    parameter int unsigned WHEEL_SLOTS = 256,
    parameter bit HAS_INITIATOR = `SWR_TB_FULL
) (
    input logic        clk,
    input logic        rst_n,
    input logic        cfg_enable,
    input logic [19:0] cfg_tick_cycles,

    output logic        req_valid,
    input  logic        req_ready,
    output logic [ 7:0] req_session,
    output logic [ 7:0] req_token,
    output logic        req_role,
    output logic [ 7:0] req_format,
    output logic        req_fu_valid,
    output logic [ 7:0] req_fu_token,
    output logic [47:0] req_fu_t1,
    output logic [47:0] req_fu_t4,

    output logic        open_valid,
    output logic [ 7:0] open_session,
    output logic [ 3:0] open_gen,
    output logic [ 7:0] open_token,
    output logic        open_role,
    output logic        open_retry,
    output logic [ 3:0] open_retries_left,
    output logic [15:0] open_burst_seq,
    output logic [ 5:0] open_exchanges,
    output logic [ 2:0] open_avg_slot,

    input  logic        out_valid,
    output logic        out_ready,
    input  logic [ 7:0] out_session,
    input  logic [ 3:0] out_gen,
    input  logic [ 7:0] out_token,
    input  logic [ 1:0] out_kind,
    input  logic        out_fu_valid,
    input  logic [47:0] out_fu_t1,
    input  logic [47:0] out_fu_t4,

    output logic       close_valid,
    input  logic       close_ready,
    output logic [7:0] close_session,
    output logic       abort_valid,
    input  logic       abort_ready,
    output logic [7:0] abort_session,
    input  logic       credit_valid,
    input  logic [1:0] credit_count,
    input  logic [5:0] credit_records,

    input  logic [11:0] space,
    output logic        reserve_valid,
    output logic [ 5:0] reserve_count,
    output logic        unreserve_valid,
    output logic [ 5:0] unreserve_count,

    input  logic        win_req,
    input  logic [ 1:0] win_op,
    input  logic [15:0] win_addr,
    input  logic [31:0] win_wdata,
    output logic        win_ack,
    output logic [31:0] win_rdata,
    output logic        win_err,

    output logic       avg_claim_valid,
    input  logic       avg_claim_ready,
    input  logic [2:0] avg_claim_slot,
    output logic       avg_free_valid,
    output logic [2:0] avg_free_slot,
    output logic       sweep_busy
);

  xchg_cfg_t cfg;
  mac_req_t  req_data;

  swr_vr_if #(
      .T(mac_req_t)
  ) mac_req (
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
  swr_win_if win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Configuration
  always_comb begin
    cfg = '0;
    cfg.enable = cfg_enable;
    cfg.tick_cycles = cfg_tick_cycles;
  end

  // MAC request
  assign req_valid = mac_req.valid;
  assign mac_req.ready = req_ready;
  assign req_data = mac_req.data;
  assign req_session = req_data.session;
  assign req_token = req_data.token;
  assign req_role = req_data.role;
  assign req_format = req_data.format;
  assign req_fu_valid = req_data.fu_valid;
  assign req_fu_token = req_data.fu_token;
  assign req_fu_t1 = req_data.fu_t1;
  assign req_fu_t4 = req_data.fu_t4;

  // Matcher side
  assign open_valid = xchg.open_valid;
  assign open_session = xchg.open_session;
  assign open_gen = xchg.open_gen;
  assign open_token = xchg.open_token;
  assign open_role = xchg.open_role;
  assign open_retry = xchg.open_retry;
  assign open_retries_left = xchg.open_retries_left;
  assign open_burst_seq = xchg.open_burst_seq;
  assign open_exchanges = xchg.open_exchanges;
  assign open_avg_slot = xchg.open_avg_slot;
  assign xchg.out_valid = out_valid;
  assign out_ready = xchg.out_ready;
  assign xchg.out_session = out_session;
  assign xchg.out_gen = out_gen;
  assign xchg.out_token = out_token;
  assign xchg.out_kind = outcome_e'(out_kind);
  assign xchg.out_fu_valid = out_fu_valid;
  assign xchg.out_fu_t1 = out_fu_t1;
  assign xchg.out_fu_t4 = out_fu_t4;
  assign close_valid = xchg.close_valid;
  assign xchg.close_ready = close_ready;
  assign close_session = xchg.close_session;
  assign abort_valid = xchg.abort_valid;
  assign xchg.abort_ready = abort_ready;
  assign abort_session = xchg.abort_session;
  assign xchg.credit_valid = credit_valid;
  assign xchg.credit_count = credit_count;
  assign xchg.credit_records = credit_records;

  // Result space
  assign credit.space = space;
  assign reserve_valid = credit.reserve_valid;
  assign reserve_count = credit.reserve_count;
  assign unreserve_valid = credit.unreserve_valid;
  assign unreserve_count = credit.unreserve_count;

  // Host window
  assign win.req = win_req;
  assign win.op = win_op_e'(win_op);
  assign win.addr = win_addr;
  assign win.wdata = win_wdata;
  assign win_ack = win.ack;
  assign win_rdata = win.rdata;
  assign win_err = win.err;

  swr_sched #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .WHEEL_SLOTS  (WHEEL_SLOTS),
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .mac_req        (mac_req.src),
      .xchg           (xchg.sched),
      .credit         (credit.user),
      .win            (win.unit),
      .avg_claim_valid(avg_claim_valid),
      .avg_claim_ready(avg_claim_ready),
      .avg_claim_slot (avg_claim_slot),
      .avg_free_valid (avg_free_valid),
      .avg_free_slot  (avg_free_slot),
      .sweep_busy     (sweep_busy)
  );

endmodule

`undef SWR_TB_TOP
`undef SWR_TB_FULL
