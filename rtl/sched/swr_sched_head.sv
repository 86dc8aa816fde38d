// Scheduler queue head

module swr_sched_head
  import swr_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter int unsigned CREDIT_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Load from the session just read, and the commit of its context
    input  logic        load,
    input  session_t    load_session,
    /* verilator lint_off UNUSEDSIGNAL */  // the request takes only some fields
    input  sess_state_t st_rd,
    input  sess_cfg_t   cfg_rd,
    input  sess_fu_t    fu_view,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic        is_init,
    input  logic        commit_done,
    input  logic        hold,
    input  logic        drop,
    output logic        busy,
    output logic        offered,
    output logic        commit,

    // Matcher slot credits and result space
    output logic [MCREDIT_W-1:0] mcred,
    input  logic                 slot_credit_valid,
    input  logic [          1:0] slot_credit_count,
    input  logic [ CREDIT_W-1:0] space,
    output logic                 reserve_valid,
    output logic [          5:0] reserve_count,

    // Send request and the exchange it opens
    output logic                      req_valid,
    input  logic                      req_ready,
    output mac_req_t                  req_data,
    output logic                      open_valid,
    output gen_t                      open_gen,
    output logic                      open_retry,
    output logic     [   RETRY_W-1:0] open_retries_left,
    output logic     [          15:0] open_burst_seq,
    output logic     [   COUNT_W-1:0] open_exchanges,
    output logic     [AVG_SLOT_W-1:0] open_avg_slot
);

  logic valid_q;
  logic offered_q;
  logic commit_q;
  mac_req_t req_q;
  logic retry_q;
  logic [1:0] need_slots_q;
  logic [COUNT_W-1:0] need_space_q;
  logic [15:0] burst_seq_q;
  logic [COUNT_W-1:0] exchanges_q;
  logic [AVG_SLOT_W-1:0] avg_slot_q;
  logic [RETRY_W-1:0] retries_q;
  gen_t gen_q;
  logic [MCREDIT_W-1:0] mcred_q;

  logic credits_ok;
  logic fu_send;
  logic reserve_fire;
  logic req_fire;

  // Wait for credits that free without the queue moving, and while a host action waits
  assign credits_ok = (mcred_q >= MCREDIT_W'(need_slots_q)) && (32'(space) >= 32'(need_space_q));
  assign reserve_fire = valid_q && !offered_q && !commit_q && !hold && credits_ok;
  assign req_fire = req_valid && req_ready;

  assign busy = valid_q;
  assign offered = offered_q;
  assign commit = commit_q;
  assign mcred = mcred_q;
  assign reserve_valid = reserve_fire && (need_space_q != '0);
  assign reserve_count = 6'(need_space_q);
  assign req_valid = rst_n && offered_q;
  assign req_data = req_q;

  // Open the exchange in the cycle the MAC takes the request
  assign open_valid = req_fire;
  assign open_gen = gen_q;
  assign open_retry = retry_q;
  assign open_retries_left = retries_q;
  assign open_burst_seq = burst_seq_q;
  assign open_exchanges = exchanges_q;
  assign open_avg_slot = avg_slot_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q   <= 1'b0;
      offered_q <= 1'b0;
      commit_q  <= 1'b0;
      mcred_q   <= MCREDIT_W'(XCHG_SLOTS);
    end else begin
      mcred_q <= mcred_q + (slot_credit_valid ? MCREDIT_W'(slot_credit_count) : '0) -
          (reserve_fire ? MCREDIT_W'(need_slots_q) : '0);
      if (load) begin
        valid_q <= 1'b1;
      end
      if (drop) begin
        valid_q <= 1'b0;
      end
      if (reserve_fire) begin
        offered_q <= 1'b1;
      end
      if (req_fire) begin
        offered_q <= 1'b0;
        commit_q  <= 1'b1;
      end
      if (commit_done) begin
        commit_q <= 1'b0;
        valid_q  <= 1'b0;
      end
    end
  end

  // Send stamps only with a responder's follow-up, else zeros
  assign fu_send = !is_init && fu_view.valid;

  // Build the request
  always_ff @(posedge clk) begin
    if (load) begin
      gen_q <= st_rd.gen;
      retry_q <= st_rd.retry;
      retries_q <= st_rd.retries_left;
      need_slots_q <= st_rd.retry ? 2'd0 : (is_init ? 2'd2 : 2'd1);
      need_space_q <= st_rd.retry ? '0 : (is_init ? cfg_rd.exchanges + 1'b1 : COUNT_W'(1));
      exchanges_q <= is_init ? cfg_rd.exchanges : '0;
      avg_slot_q <= is_init ? st_rd.avg_slot : '0;
      req_q <= '{
          session: load_session,
          token: next_token(st_rd.token),
          role: is_init ? ROLE_INITIATOR : ROLE_RESPONDER,
          format: cfg_rd.format,
          fu_valid: fu_send,
          fu_token: fu_send ? fu_view.token : '0,
          fu_t1: fu_send ? fu_view.t1 : '0,
          fu_t4: fu_send ? fu_view.t4 : '0
      };
      burst_seq_q <= st_rd.burst_seq;
      if (st_rd.count == '0 && !st_rd.retry) begin
        burst_seq_q <= st_rd.burst_seq + 1'b1;
      end
    end
  end

endmodule
