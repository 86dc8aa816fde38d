// Matcher record proof harness

module swr_matcher_formal
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS  = 2,
    parameter int unsigned SLOTS         = 2,
    parameter bit          HAS_INITIATOR = 1'b0,
    parameter int unsigned TIMEOUT_MAX   = 15,
    parameter bit          CHECK_CLAIMS  = 1'b0,
    parameter bit          GUIDE         = 1'b0,
    parameter bit          DEEP_COVER    = 1'b0
) (
    input logic clk,
    input logic [23:0] xchg_timeout,
    input logic [23:0] report_timeout,
    input logic txd_valid,
    input logic [$bits(mac_txdone_t)-1:0] txd_data,
    input logic rx_valid,
    input logic [$bits(mac_rx_t)-1:0] rx_data,
    input logic open_valid,
    input session_t open_session,
    input gen_t open_gen,
    input token_t open_token,
    input logic open_retry,
    input logic [3:0] open_retries_left,
    input logic [15:0] open_burst_seq,
    input logic out_ready,
    input logic abort_valid,
    input session_t abort_session,
    input logic req_ready,
    input logic rsp_valid,
    input logic [$bits(join_rsp_t)-1:0] rsp_data,
    input logic late_keep,
    input logic rec_ready,
    input logic rec_accepted,
    input logic avg_ready
);

  localparam int unsigned COUNT_W = $clog2(SLOTS + 2) + 1;
  localparam int unsigned CREDIT_W = $clog2(SLOTS + 1) + 1;
  localparam int unsigned WAIT_W = 6;

  logic rst_n;
  logic [3:0] cycle_q = '0;
  xchg_cfg_t cfg;
  mac_txdone_t txd_event;
  mac_rx_t rx_event;
  join_rsp_t rsp;
  mtch_cnt_evt_t cnt_event;
  /* verilator lint_off UNUSEDSIGNAL */
  logic sweep_busy;
  /* verilator lint_on UNUSEDSIGNAL */
  xchg_rec_t record;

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

  logic op_claim_rx;
  logic op_claim_tx;
  logic op_cancel;

  // Reset in the first cycle only
  assign rst_n = cycle_q != '0;

  always_ff @(posedge clk) begin
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
  end

  // Timeouts
  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.xchg_timeout = xchg_timeout;
    cfg.report_timeout = report_timeout;
  end

  // MAC, scheduler, frame table and host stand-ins
  assign txd_event = mac_txdone_t'(txd_data);
  assign rx_event = mac_rx_t'(rx_data);
  assign rsp = join_rsp_t'(rsp_data);
  assign record = xchg_rec_t'(rec.data);

  assign txdone.valid = txd_valid;
  assign txdone.data = txd_event;
  assign rx.valid = rx_valid;
  assign rx.data = rx_event;

  assign xchg.open_valid = open_valid;
  assign xchg.open_session = open_session;
  assign xchg.open_gen = open_gen;
  assign xchg.open_token = open_token;
  assign xchg.open_role = ROLE_RESPONDER;
  assign xchg.open_retry = open_retry;
  assign xchg.open_retries_left = open_retries_left;
  assign xchg.open_burst_seq = open_burst_seq;
  assign xchg.open_exchanges = '0;
  assign xchg.open_avg_slot = '0;
  assign xchg.out_ready = out_ready;
  assign xchg.close_valid = 1'b0;
  assign xchg.close_session = '0;
  assign xchg.abort_valid = abort_valid;
  assign xchg.abort_session = abort_session;

  assign ftab.req_ready = req_ready;
  assign ftab.rsp_valid = rsp_valid;
  assign ftab.rsp = rsp;

  assign rec.ready = rec_ready;
  assign avg.ready = avg_ready;

  swr_matcher #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .HAS_INITIATOR(HAS_INITIATOR),
      .SLOTS        (SLOTS)
  ) u_matcher (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .txdone         (txdone.dst),
      .rx             (rx.dst),
      .xchg           (xchg.matcher),
      .ftab           (ftab.matcher),
      .rec            (rec.src),
      .rec_accepted   (rec_accepted),
      .avg            (avg.src),
      .avg_floor_valid(1'b0),
      .avg_floor_flag (1'b0),
      .cnt_event      (cnt_event),
      .sweep_busy     (sweep_busy)
  );

  // Transfers at the ports
  logic open_new;
  logic open_resend;
  logic out_fire;
  logic rec_fire;
  logic req_fire;
  logic abort_done;

  assign open_new = open_valid && !open_retry;
  assign open_resend = open_valid && open_retry;
  assign out_fire = xchg.out_valid && out_ready;
  assign rec_fire = rec.valid && rec_ready;
  assign req_fire = ftab.req_valid && req_ready;
  assign abort_done = abort_valid && xchg.abort_ready;

  // Scheduler view: credits, sessions in flight, re-sends owed, generations
  logic [CREDIT_W-1:0] credits_q;
  logic [NUM_SESSIONS-1:0] flight_q;
  logic [NUM_SESSIONS-1:0] resend_q;
  logic [NUM_SESSIONS-1:0][GEN_W-1:0] gen_q;
  logic [NUM_SESSIONS-1:0][TOKEN_W-1:0] token_q;
  token_t token_next;
  logic abort_held_q;

  // Tokens count per session and skip 0
  assign token_next = (token_q[open_session] == '1) ? TOKEN_W'(1) : token_q[open_session] + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_q <= CREDIT_W'(SLOTS);
      flight_q <= '0;
      resend_q <= '0;
      abort_held_q <= 1'b0;
      gen_q <= '0;
      token_q <= '0;
    end else begin
      credits_q <= credits_q - CREDIT_W'(open_new) +
          (xchg.credit_valid ? CREDIT_W'(xchg.credit_count) : '0);
      abort_held_q <= abort_valid && !xchg.abort_ready;
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        if (out_fire && 32'(xchg.out_session) == s && xchg.out_gen == gen_q[s]) begin
          if (xchg.out_kind == OUT_NEXT) begin
            flight_q[s] <= 1'b0;
          end
          if (xchg.out_kind == OUT_RETRY) begin
            resend_q[s] <= 1'b1;
          end
        end
        if (open_resend && 32'(open_session) == s) begin
          resend_q[s] <= 1'b0;
        end
        if (open_valid && 32'(open_session) == s) begin
          token_q[s] <= token_next;
        end
        if (open_new && 32'(open_session) == s) begin
          flight_q[s] <= 1'b1;
        end
        if (abort_done && 32'(abort_session) == s) begin
          flight_q[s] <= 1'b0;
          resend_q[s] <= 1'b0;
          gen_q[s] <= gen_q[s] + 1'b1;
        end
      end
    end
  end

  // Frame table view: one outstanding claim per slot and direction
  logic [SLOTS-1:0][1:0] claim_q;
  logic [SLOTS-1:0][1:0][TAG_W-1:0] claim_tag_q;
  logic rsp_held_q;
  logic rsp_new;
  logic rsp_slot_ok;
  logic rsp_match_tx;
  logic rsp_match_rx;
  logic req_slot_ok;
  logic req_claim;
  logic req_dir;

  // A cancel can leave one late answer of its claim, which comes before the answers of the
  // claims taken after the cancel. A cancel does not name its direction, so a tag that the
  // slot's last claims of both directions carry leaves no late answer.
  logic late_q;
  slot_t late_slot_q;
  logic late_dir_q;
  tag_t late_tag_q;
  logic late_shown_q;
  logic late_other_q;
  logic [SLOTS-1:0][1:0] after_q;
  logic rsp_late;
  logic late_take;
  logic late_other;
  logic late_check_q;
  logic rsp_after;

  swr_join_op_names u_op_names (
      .link    (ftab.ftab),
      .claim_rx(op_claim_rx),
      .claim_tx(op_claim_tx),
      .cancel  (op_cancel)
  );

  assign rsp_new = rsp_valid && !rsp_held_q;
  assign rsp_slot_ok = 32'(rsp.slot) < SLOTS;
  assign rsp_match_tx = rsp_slot_ok && claim_q[rsp.slot][1] && claim_tag_q[rsp.slot][1] == rsp.tag;
  assign rsp_match_rx = rsp_slot_ok && claim_q[rsp.slot][0] && claim_tag_q[rsp.slot][0] == rsp.tag;
  assign req_slot_ok = 32'(ftab.req_slot) < SLOTS;
  assign req_claim = op_claim_tx || op_claim_rx;
  assign req_dir = op_claim_tx;
  assign rsp_late = rsp_new && late_q && rsp.slot == late_slot_q && rsp.tag == late_tag_q;
  assign late_take = rsp_valid && ftab.rsp_ready && (rsp_late || late_shown_q);
  assign late_other = rsp_late ? (late_dir_q ? rsp_match_rx : rsp_match_tx) : late_other_q;
  assign rsp_after = rsp_slot_ok &&
      (rsp_match_tx ? after_q[rsp.slot][1] : rsp_match_rx && after_q[rsp.slot][0]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      claim_q <= '0;
      rsp_held_q <= 1'b0;
      late_q <= 1'b0;
      late_shown_q <= 1'b0;
      late_other_q <= 1'b0;
      late_check_q <= 1'b0;
      after_q <= '0;
    end else begin
      rsp_held_q <= rsp_valid && !ftab.rsp_ready;

      // Clear the claim an answer takes, then apply the request
      if (rsp_new && !rsp_late && rsp_match_tx) begin
        claim_q[rsp.slot][1] <= 1'b0;
      end else if (rsp_new && !rsp_late && rsp_match_rx) begin
        claim_q[rsp.slot][0] <= 1'b0;
      end
      if (req_fire && req_slot_ok && req_claim) begin
        claim_q[ftab.req_slot][req_dir] <= 1'b1;
        claim_tag_q[ftab.req_slot][req_dir] <= ftab.req_tag;
        after_q[ftab.req_slot][req_dir] <= late_q;
      end
      if (req_fire && req_slot_ok && op_cancel) begin
        for (int d = 0; d < 2; d++) begin
          if (claim_q[ftab.req_slot][d] && claim_tag_q[ftab.req_slot][d] == ftab.req_tag) begin
            claim_q[ftab.req_slot][d] <= 1'b0;
            if (late_keep && !late_q && claim_tag_q[ftab.req_slot][!d] != ftab.req_tag) begin
              late_q <= 1'b1;
              late_slot_q <= ftab.req_slot;
              late_dir_q <= d[0];
              late_tag_q <= ftab.req_tag;
            end
          end
        end
      end

      // End the late answer when it is shown, and follow it until it is taken
      if (rsp_late) begin
        late_q <= 1'b0;
        after_q <= '0;
        late_other_q <= late_other;
      end
      if (late_take) begin
        late_shown_q <= 1'b0;
      end else if (rsp_late) begin
        late_shown_q <= 1'b1;
      end
      late_check_q <= late_take && !late_other;
    end
  end

  // Host view: records sent and not yet accepted
  logic [WAIT_W-1:0] unaccepted_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unaccepted_q <= '0;
    end else begin
      unaccepted_q <= unaccepted_q + WAIT_W'(rec_fire) - WAIT_W'(rec_accepted);
    end
  end

  // Other held requests
  // Only the fields that steer the matcher are compared, so stamps are not held in flops
  typedef struct packed {
    session_t session;
    token_t token;
    tag_t tag;
    rx_kind_e kind;
    logic fu_valid;
    token_t fu_token;
  } rx_control_t;

  typedef struct packed {
    slot_t slot;
    tag_t tag;
    meas_status_e status;
    epoch_t epoch;
  } rsp_control_t;

  logic txd_held_q;
  logic rx_held_q;
  mac_txdone_t txd_prev_q;
  rx_control_t rx_control;
  rx_control_t rx_prev_q;
  rsp_control_t rsp_control;
  rsp_control_t rsp_prev_q;
  session_t abort_prev_q;

  assign rx_control = '{rx_event.session, rx_event.token, rx_event.tag, rx_event.kind,
                        rx_event.fu_valid, rx_event.fu_token};
  assign rsp_control = '{rsp.slot, rsp.tag, rsp.status, rsp.epoch};

  always_ff @(posedge clk) begin
    txd_held_q <= rst_n && txd_valid && !txdone.ready;
    rx_held_q <= rst_n && rx_valid && !rx.ready;
    txd_prev_q <= txd_event;
    rx_prev_q <= rx_control;
    rsp_prev_q <= rsp_control;
    abort_prev_q <= abort_session;
  end

  // Proof bookkeeping: exchanges waiting for their record, and recorded exchanges whose
  // slot has not come back
  logic [NUM_SESSIONS-1:0][COUNT_W-1:0] pending_q;
  logic [COUNT_W-1:0] recorded_q;
  logic [NUM_SESSIONS-1:0][1:0] records_q;
  logic record_session_ok;

  assign record_session_ok = 32'(record.session) < NUM_SESSIONS;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= '0;
      recorded_q <= '0;
      records_q <= '0;
    end else begin
      for (int s = 0; s < NUM_SESSIONS; s++) begin
        pending_q[s] <= pending_q[s] + COUNT_W'(open_new && 32'(open_session) == s) -
            COUNT_W'(rec_fire && 32'(record.session) == s);
        if (rec_fire && 32'(record.session) == s && records_q[s] != '1) begin
          records_q[s] <= records_q[s] + 1'b1;
        end
      end
      recorded_q <= recorded_q + COUNT_W'(rec_fire) -
          (xchg.credit_valid ? COUNT_W'(xchg.credit_count) : '0);
    end
  end

  // Environment rules from the specification

  // The scheduler and the MAC name configured sessions only
  a_open_session :
  assume property (@(posedge clk) !open_valid || 32'(open_session) < NUM_SESSIONS);
  a_txd_session :
  assume property (@(posedge clk) !txd_valid || 32'(txd_event.session) < NUM_SESSIONS);
  a_rx_session :
  assume property (@(posedge clk) !rx_valid || 32'(rx_event.session) < NUM_SESSIONS);
  a_abort_session :
  assume property (@(posedge clk) !abort_valid || 32'(abort_session) < NUM_SESSIONS);

  // Timeouts are small so that they run out within the depth, and may change at any time
  a_timeouts :
  assume property (@(posedge clk) xchg_timeout <= 24'(TIMEOUT_MAX) &&
                   report_timeout <= 24'(TIMEOUT_MAX));

  // A new exchange needs a credit, a session not in flight and no abort of it being held
  a_open_credit :
  assume property (@(posedge clk) !open_new || credits_q != '0);
  a_open_idle :
  assume property (@(posedge clk) !open_new || !flight_q[open_session]);
  a_open_abort :
  assume property (@(posedge clk) !open_valid || !abort_held_q || abort_session != open_session);

  // A re-send follows the session's OUT_RETRY
  a_resend :
  assume property (@(posedge clk) !open_resend || resend_q[open_session]);

  // Every send, re-sends too, takes the session's next token
  a_open_token :
  assume property (@(posedge clk) !open_valid || open_token == token_next);

  // The MAC reports only frames that were sent: a TX-done or response of our own frame names
  // no token newer than the session's last send
  logic [TOKEN_W-1:0] txd_age;
  logic [TOKEN_W-1:0] rx_age;

  assign txd_age = token_q[txd_event.session] - txd_event.token;
  assign rx_age = token_q[rx_event.session] - rx_event.token;

  a_txd_sent :
  assume property (@(posedge clk) !txd_valid || txd_event.kind != TXK_FRAME ||
                   !txd_age[TOKEN_W-1]);
  a_rx_sent :
  assume property (@(posedge clk) !rx_valid || rx_event.kind != RXK_RESPONSE || !rx_age[TOKEN_W-1]);

  // Opens carry the session's generation, which an abort advances
  a_open_gen :
  assume property (@(posedge clk) !open_valid || open_gen == gen_q[open_session]);

  // The scheduler sends no opens or aborts during reset
  a_reset_quiet :
  assume property (@(posedge clk) rst_n || (!open_valid && !abort_valid && !txd_valid &&
                                            !rx_valid && !rsp_valid && !rec_accepted));

  // Requests hold until taken
  a_txd_hold :
  assume property (@(posedge clk) !txd_held_q || (txd_valid && txd_event == txd_prev_q));
  a_rx_hold :
  assume property (@(posedge clk) !rx_held_q || (rx_valid && rx_control == rx_prev_q));
  a_rsp_hold :
  assume property (@(posedge clk) !rsp_held_q || (rsp_valid && rsp_control == rsp_prev_q));
  a_abort_hold :
  assume property (@(posedge clk) !abort_held_q || (abort_valid && abort_session == abort_prev_q));

  // The frame table answers each outstanding claim once. After taking a cancel it answers
  // the claim only if it was already fetching the answer, once, and ahead of the answers to
  // claims taken after the cancel. A tag comes back only after its entry has been allocated
  // again, which ends a fetch that has not reached its load step, so a claim of the same slot,
  // direction and tag is taken only after the late answer has been shown.
  a_rsp_claimed :
  assume property (@(posedge clk) !rsp_new || rsp_late || rsp_match_tx || rsp_match_rx);
  a_rsp_late_first :
  assume property (@(posedge clk) !(rsp_new && late_q && !rsp_late && rsp_after));
  a_late_tag :
  assume property (@(posedge clk) !(req_fire && req_claim && late_q && !rsp_late &&
                                    ftab.req_slot == late_slot_q && req_dir == late_dir_q &&
                                    ftab.req_tag == late_tag_q));

  // The host accepts only records it has received
  a_accepted :
  assume property (@(posedge clk) !rec_accepted || unaccepted_q != '0 || rec_fire);

  // Narrow the search for cover traces only: every ready is high, and exchanges end by their
  // TX-done, a timeout or an abort, without responses. Every trace found is also a trace of the
  // full setting.
  a_guide :
  assume property (@(posedge clk) !GUIDE || (out_ready && rec_ready && req_ready && avg_ready &&
                                             !rx_valid && !rsp_valid));

  // Proof obligations

  // Every record names a session with an exchange waiting for its record
  p_record_owned :
  assert property (@(posedge clk) !(rst_n && rec_fire) ||
                   (record_session_ok && pending_q[record.session] != '0));

  // A slot comes back only after the record of its exchange
  p_credit_recorded :
  assert property (@(posedge clk) !(rst_n && xchg.credit_valid) ||
                   (xchg.credit_count == 2'd1 && recorded_q != '0));

  // With every slot back, every exchange has exactly one record
  p_all_recorded :
  assert property (@(posedge clk) !(rst_n && credits_q == CREDIT_W'(SLOTS)) ||
                   (pending_q == '0 && recorded_q == '0));

  // Claims name used slots, one per slot and direction
  p_claim_slot :
  assert property (@(posedge clk) !(rst_n && ftab.req_valid) || req_slot_ok);
  if (CHECK_CLAIMS) begin : g_claims
    p_claim_once :
    assert property (@(posedge clk) !(rst_n && req_fire && req_claim && req_slot_ok) ||
                     !claim_q[ftab.req_slot][req_dir]);

    // A late answer joins nothing, so it is counted as unmatched. An outstanding claim of the
    // other direction with the same tag is left out, because the answer does not say which
    // direction it is for.
    p_late_unmatched :
    assert property (@(posedge clk) !(rst_n && late_check_q) ||
                     cnt_event.join_unmatched);
  end

  // Depth witnesses: a re-send, an abort and an exchange of each session
  if (!DEEP_COVER) begin : g_cover
    c_record_first :
    cover property (@(posedge clk) rst_n && rec_fire && records_q[record.session] == 2'd0);
    c_both_sessions :
    cover property (@(posedge clk) rst_n && records_q[0] != '0 && records_q[1] != '0);
    c_resend :
    cover property (@(posedge clk) rst_n && open_resend);
    c_aborted :
    cover property (@(posedge clk) rst_n && rec_fire && record.status == XST_ABORTED);
  end

  // The second exchange of each session, which the deep bounded check must hold
  if (DEEP_COVER) begin : g_deep_cover
    c_second_each :
    cover property (@(posedge clk) rst_n && records_q[0] == 2'd2 && records_q[1] == 2'd2);
  end

endmodule
