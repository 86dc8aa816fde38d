// Scheduler assertions

module swr_sched_chk
  import swr_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 256,
    parameter int unsigned SESS_W = 8
) (
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic sweep_busy,
    input logic mac_valid,
    input logic mac_ready,
    input mac_req_t mac_data,
    input logic open_valid,
    input logic open_retry,
    input gen_t open_gen,
    input logic out_valid,
    input logic out_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // session bits above the build's sessions are 0
    input session_t out_session,
    /* verilator lint_on UNUSEDSIGNAL */
    input gen_t out_gen,
    input outcome_e out_kind,
    input logic abort_valid,
    input logic abort_ready,
    input session_t abort_session,
    input logic close_valid,
    input logic close_ready,
    input session_t close_session,
    input logic win_req,
    input logic win_ack,
    input logic reserve_valid,
    input logic [11:0] space,
    input logic head_valid,
    input logic head_offered,
    input logic head_commit,
    input logic head_drop,
    input logic [SESS_W-1:0] head_session,
    input logic host_abort,
    input logic [SESS_W-1:0] host_session,
    input logic [MCREDIT_W-1:0] mcred,
    input logic disp_out_valid,
    input logic disp_pop,
    input logic close_push,
    input logic close_in_ready,
    input logic row_decided,
    input logic decided_linked,
    input sess_state_e decided_state,
    input logic [11:0] decided_duration
);

  localparam int unsigned DISPATCH_BOUND = 12 * NUM_SESSIONS + 8;
  localparam int unsigned SESS_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int unsigned WAIT_W = $clog2(DISPATCH_BOUND + 2);

  logic mac_fire;
  logic [NUM_SESSIONS-1:0] outstanding;
  logic [NUM_SESSIONS-1:0] retry_wait;
  logic out_current;
  role_e issued_role[NUM_SESSIONS];
  gen_t issued_gen[NUM_SESSIONS];
  logic [WAIT_W-1:0] wait_q;
  logic credits_plenty;

  assign mac_fire = mac_valid && mac_ready;
  assign credits_plenty = (mcred >= MCREDIT_W'(2)) && (space >= 12'd33);

  // An outcome of the exchange in flight that the scheduler acts on
  assign out_current = out_valid && out_ready && outstanding[SESS_AW'(out_session)] &&
      !retry_wait[SESS_AW'(out_session)] && out_gen == issued_gen[SESS_AW'(out_session)];

  // Track the sessions with an exchange or burst in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      retry_wait  <= '0;
    end else begin
      if (out_current && ((issued_role[SESS_AW'(out_session)] == ROLE_RESPONDER && out_kind == OUT_NEXT) ||
                          out_kind == OUT_BURST_END)) begin
        outstanding[SESS_AW'(out_session)] <= 1'b0;
      end
      if (out_current && out_kind == OUT_RETRY) begin
        retry_wait[SESS_AW'(out_session)] <= 1'b1;
      end
      if (abort_valid && abort_ready) begin
        outstanding[SESS_AW'(abort_session)] <= 1'b0;
        retry_wait[SESS_AW'(abort_session)]  <= 1'b0;
      end
      if (mac_fire) begin
        outstanding[SESS_AW'(mac_data.session)] <= 1'b1;
        retry_wait[SESS_AW'(mac_data.session)]  <= 1'b0;
        issued_role[SESS_AW'(mac_data.session)] <= mac_data.role;
        issued_gen[SESS_AW'(mac_data.session)]  <= open_gen;
      end
    end
  end

  // Count cycles in which the dispatch queue could move but does not
  always_ff @(posedge clk) begin
    if (!rst_n || !enable || !disp_out_valid || disp_pop || mac_fire || out_valid || win_req ||
        !mac_ready || !credits_plenty) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // No request is offered while the reset is low, from its first cycle on
  a_req_reset :
  assert property (disable iff (1'b0) !rst_n |-> !mac_valid);

  // An abort of the head's session drops an entry that has reserved nothing
  a_abort_head :
  assert property (host_abort && head_valid && head_session == host_session |->
                   head_drop && !head_offered && !head_commit && !reserve_valid);

  a_drop_head :
  assert property (head_drop |=> !head_valid && !mac_valid);

  // Nothing leaves during the sweep
  a_sweep_quiet :
  assert property (sweep_busy |-> !mac_valid && !win_ack && !out_ready && !reserve_valid);

  // MAC request held until taken
  a_req_stable :
  assert property (mac_valid && !mac_ready |=> mac_valid && $stable(mac_data));

  // Every open is the request the MAC took
  a_open_with_fire :
  assert property (open_valid == mac_fire);

  // Never issue a session twice
  a_no_double_issue :
  assert property (mac_fire && !open_retry |-> !outstanding[SESS_AW'(mac_data.session)]);

  // A re-send goes only to a session in flight
  a_retry_in_flight :
  assert property (mac_fire && open_retry |-> outstanding[SESS_AW'(mac_data.session)]);

  // Tokens are never 0
  a_token_nonzero :
  assert property (mac_valid |-> mac_data.token != '0);

  // A request without follow-up carries no stamps
  a_fu_zero :
  assert property (mac_valid && !mac_data.fu_valid |->
                   mac_data.fu_token == '0 && mac_data.fu_t1 == '0 && mac_data.fu_t4 == '0);

  // The row keeps no linked bit, so every decision must agree with the state it derives from
  a_linked_derived :
  assert property (row_decided |-> decided_linked == linked_of(decided_state, decided_duration));

  // Dispatch within the bound while credits and the MAC allow it
  a_dispatch_bound :
  assert property (32'(wait_q) < DISPATCH_BOUND);

  // The close queue never fills
  a_close_room :
  assert property (close_push |-> close_in_ready);

  // Matcher credits stay within the slots
  a_credit_range :
  assert property (32'(mcred) <= XCHG_SLOTS);

  // Close and abort held until taken
  a_close_stable :
  assert property (close_valid && !close_ready |=> close_valid && $stable(close_session));

  a_abort_stable :
  assert property (abort_valid && !abort_ready |=> abort_valid && $stable(abort_session));

  c_retry_issued :
  cover property (mac_fire && open_retry);

  c_stale_drop :
  cover property (disp_pop && !mac_valid && !mac_fire);

endmodule

bind swr_sched swr_sched_chk #(
    .NUM_SESSIONS(NUM_SESSIONS),
    .SESS_W      (SESS_AW)
) u_sched_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .enable          (cfg.enable),
    .sweep_busy      (sweep_busy),
    .mac_valid       (mac_req.valid),
    .mac_ready       (mac_req.ready),
    .mac_data        (mac_req.data),
    .open_valid      (xchg.open_valid),
    .open_retry      (xchg.open_retry),
    .open_gen        (xchg.open_gen),
    .out_valid       (xchg.out_valid),
    .out_ready       (xchg.out_ready),
    .out_session     (xchg.out_session),
    .out_gen         (xchg.out_gen),
    .out_kind        (xchg.out_kind),
    .abort_valid     (xchg.abort_valid),
    .abort_ready     (xchg.abort_ready),
    .abort_session   (xchg.abort_session),
    .close_valid     (xchg.close_valid),
    .close_ready     (xchg.close_ready),
    .close_session   (xchg.close_session),
    .win_req         (win.req),
    .win_ack         (win.ack),
    .reserve_valid   (credit.reserve_valid),
    .space           (12'(credit.space)),
    .head_valid      (hd_valid),
    .head_offered    (hd_offered),
    .head_commit     (commit),
    .head_drop       (head_drop),
    .head_session    (hd_sess),
    .host_abort      (dec_abort),
    .host_session    (op_sess_q),
    .mcred           (mcred),
    .disp_out_valid  (disp_out_valid),
    .disp_pop        (disp_pop),
    .close_push      (close_push),
    .close_in_ready  (close_in_ready),
    .row_decided     (seq_q == SQ_DEC && row_en && row_we),
    .decided_linked  (st_new.linked),
    .decided_state   (st_new.state),
    .decided_duration(cfg_new.burst_duration)
);
