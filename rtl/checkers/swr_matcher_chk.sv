// Matcher assertions

module swr_matcher_chk
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_busy,
    input logic txd_ready,
    input logic rx_ready,
    input logic rec_valid,
    input logic rec_ready,
    input logic [REC_W-1:0] rec_data,
    input logic avg_valid,
    input logic avg_ready,
    input avg_xchg_t avg_data,
    input logic avg_floor_valid,
    input logic out_valid,
    input logic out_ready,
    input session_t out_session,
    input token_t out_token,
    input outcome_e out_kind,
    input logic req_valid,
    input logic req_ready,
    input tag_t req_tag,
    input slot_t req_slot,
    input logic credit_valid,
    input logic [1:0] credit_count,
    input logic [COUNT_W-1:0] credit_records,
    input logic open_valid,
    input logic open_drop,
    input logic queue_write,
    input logic queue_full,
    input logic abort_valid,
    input logic abort_ready,
    input logic close_valid,
    input logic close_ready,
    // Stage 2 and the slot flags
    input logic pipe_busy,
    input logic s2_act,
    input cmd_t r2_cmd,
    input session_t r2_session,
    /* verilator lint_off UNUSEDSIGNAL */  // the last token is not checked
    input entry_t r2_entry,
    input sflags_t flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [XCHG_SLOTS-1:0] rx_held,
    input burst_flags_t [BURSTS-1:0] burst_flags,
    input logic [BURSTS-1:0] burst_used,
    input logic s2_write,
    input slot_t s2_target,
    input srow_t s2_row,
    input logic row0_write,
    input logic row1_write,
    input logic take_timeout,
    // Sweep checks, stamps and the timeouts they are measured against
    input slot_t timeout_slot,
    input logic stamp_load,
    input logic [TIMER_W-1:0] xchg_timeout,
    input logic [TIMER_W-1:0] report_timeout,
    // Peer frame waiting for its lane
    input logic frame_wait,
    input session_t frame_session,
    // Record ownership, from ports only
    input session_t open_session,
    input role_e open_role,
    input logic open_retry,
    input logic [REC_W-1:0] rec_port,
    // Follow-up stamps, floor answers and acceptances placed by count
    input logic follow_take,
    input logic follow_busy,
    input logic [XCHG_SLOTS-1:0] floor_hit,
    input logic [XCHG_SLOTS-1:0] acc_done
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // MAC ports stay closed during the sweep
  a_sweep_txd :
  assert property (sweep_busy |-> !txd_ready);
  a_sweep_rx :
  assert property (sweep_busy |-> !rx_ready);

  // Valid and payload hold until the transfer
  a_rec_hold :
  assert property (rec_valid && !rec_ready |=> rec_valid && $stable(rec_data));
  a_avg_hold :
  assert property (avg_valid && !avg_ready |=> avg_valid && $stable(avg_data));
  a_out_hold :
  assert property (out_valid && !out_ready |=> out_valid && $stable(
      out_session
  ) && $stable(
      out_token
  ) && $stable(
      out_kind
  ));
  a_req_hold :
  assert property (req_valid && !req_ready |=> req_valid && $stable(req_tag) && $stable(req_slot));

  // Take a follow-up only while the stamp registers are free
  a_follow_free :
  assert property (follow_take |-> !follow_busy);

  // Give each floor answer to exactly one slot, and each acceptance to at most one
  a_floor_placed :
  assert property (avg_floor_valid |-> $onehot(floor_hit));
  a_accept_placed :
  assert property ($onehot0(acc_done));

  // Every floor answer follows an averaging transfer that has none yet
  localparam int unsigned FLOOR_OWE_W = $clog2(XCHG_SLOTS + 1) + 1;

  logic [FLOOR_OWE_W-1:0] floor_owed_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      floor_owed_q <= '0;
    end else begin
      floor_owed_q <= floor_owed_q + FLOOR_OWE_W'(avg_valid && avg_ready) -
          FLOOR_OWE_W'(avg_floor_valid);
    end
  end

  a_floor_owed :
  assert property (avg_floor_valid |-> floor_owed_q != '0);
  a_floor_bound :
  assert property (32'(floor_owed_q) <= XCHG_SLOTS);

  // An averaging transfer never carries cause 4, and a record carries it only in the initiator
  // role
  xchg_rec_t shown_record;

  assign shown_record = xchg_rec_t'(rec_data);

  a_avg_no_floor :
  assert property (avg_valid |-> !avg_data.integrity.rtt_floor);
  a_rec_floor_role :
  assert property (rec_valid && shown_record.integrity.rtt_floor |->
                   shown_record.role == ROLE_INITIATOR);

  // Credits come back one slot or one burst at a time
  a_credit :
  assert property (credit_valid |-> credit_count == 2'd1 || credit_count == 2'd2);

  // Unused records come only with a burst's credits, at most its reservation
  a_credit_records :
  assert property (credit_records != '0 |->
                   credit_valid && credit_count == 2'd2 && 32'(credit_records) <= AVG_DEPTH + 1);

  // The scheduler never opens without a free slot, nor retries without a slot waiting
  a_open_slot :
  assert property (!open_drop);

  // The open queue never overflows, because every queued open maps to its own slot
  a_open_queue :
  assert property (!(queue_write && queue_full));

  // Host requests are answered only while they are raised
  a_abort_ready :
  assert property (abort_ready |-> abort_valid);
  a_close_ready :
  assert property (close_ready |-> close_valid);

  // Keep a copy of every slot row as stage 2 writes it
  srow_t shadow_row[XCHG_SLOTS];

  always_ff @(posedge clk) begin
    if (s2_act && s2_write) begin
      shadow_row[s2_target] <= s2_row;
    end
  end

  // Stage 2 sees a word that names live slots of its own session
  a_word_exchange :
  assert property (s2_act && !rowless(
      r2_cmd.pass
  ) && r2_entry.xv |-> flags.busy[r2_entry.xslot] && !flags.ended[r2_entry.xslot] &&
      shadow_row[r2_entry.xslot].session == r2_session);
  a_word_report0 :
  assert property (s2_act && !rowless(
      r2_cmd.pass
  ) && r2_entry.rv0 |-> flags.busy[r2_entry.rslot0] && !flags.ended[r2_entry.rslot0] &&
      shadow_row[r2_entry.rslot0].session == r2_session);
  a_word_report1 :
  assert property (s2_act && !rowless(
      r2_cmd.pass
  ) && r2_entry.rv1 |-> flags.busy[r2_entry.rslot1] && !flags.ended[r2_entry.rslot1] &&
      shadow_row[r2_entry.rslot1].session == r2_session);

  // A live burst's table entry stays claimed, and its primary stays a live primary
  a_word_burst :
  assert property (s2_act && !rowless(r2_cmd.pass) && r2_entry.bv |-> burst_used[r2_entry.bidx]);
  a_word_primary :
  assert property (s2_act && !rowless(
      r2_cmd.pass
  ) && r2_entry.bv |-> flags.primary[r2_entry.bslot] &&
      shadow_row[r2_entry.bslot].session == r2_session);

  // A pass acts within six cycles of its issue
  logic [2:0] pass_age_q;

  always_ff @(posedge clk) begin
    if (!rst_n || !pipe_busy) begin
      pass_age_q <= '0;
    end else if (pass_age_q != '1) begin
      pass_age_q <= pass_age_q + 1'b1;
    end
  end

  a_pass_bound :
  assert property (pass_age_q <= 3'd5);

  // A burst's two slots point at each other
  for (genvar i = 0; i < XCHG_SLOTS; i++) begin : g_slot
    a_partner :
    assert property (flags.member[i] |->
                     flags.member[shadow_row[i].partner] &&
                     shadow_row[shadow_row[i].partner].partner == SLOT_W'(i) &&
                     shadow_row[shadow_row[i].partner].session == shadow_row[i].session);
    a_member_burst :
    assert property (flags.member[i] |-> burst_used[shadow_row[i].burst]);
    // A finished burst owes its end outcome exactly when it was not aborted
    a_finish_outcome :
    assert property ($rose(
        flags.finish[i]
    ) |-> flags.out_pend[i] == !burst_flags[shadow_row[i].burst].aborted);
    a_free_idle :
    assert property (!flags.busy[i] |-> !flags.present[i] && !flags.out_pend[i] &&
                     !flags.rec_pend[i]);
    // Only a waiting cancel holds a claim back
    a_held_claim :
    assert property (rx_held[i] |-> flags.rx_state[i] == CL_CANCEL);
  end

  // Record ownership
  // Counted at the ports only, so the checks hold whatever the slots look like inside.
  // A responder exchange is opened by an open without open_retry and owes exactly one record
  // of its session. A retired responder slot returns one credit, a burst two.
  localparam int unsigned OWE_W = $clog2(XCHG_SLOTS + 1) + 1;

  xchg_rec_t owned_record;
  logic owned_rec_fire;
  logic owned_open;
  logic owned_resp_open;
  logic owned_resp_rec;
  logic owned_resp_credit;
  logic [OWE_W-1:0] owed_q[MAX_SESSIONS];
  logic [OWE_W-1:0] owed_total_q;
  logic [OWE_W-1:0] recorded_q;
  logic [OWE_W-1:0] slots_out_q;
  logic [MAX_SESSIONS-1:0] burst_seen_q;

  assign owned_record = xchg_rec_t'(rec_port);
  assign owned_rec_fire = rec_valid && rec_ready;
  assign owned_open = open_valid && !open_retry;
  assign owned_resp_open = owned_open && open_role == ROLE_RESPONDER;
  assign owned_resp_rec = owned_rec_fire && owned_record.role == ROLE_RESPONDER;
  assign owned_resp_credit = credit_valid && credit_count == 2'd1;

  // Count owed records per session, records whose slot is still out, and slots out
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < MAX_SESSIONS; s++) begin
        owed_q[s] <= '0;
      end
      owed_total_q <= '0;
      recorded_q   <= '0;
      slots_out_q  <= '0;
      burst_seen_q <= '0;
    end else begin
      for (int s = 0; s < MAX_SESSIONS; s++) begin
        owed_q[s] <= owed_q[s] + OWE_W'(owned_resp_open && 32'(open_session) == s) -
            OWE_W'(owned_resp_rec && 32'(owned_record.session) == s);
      end
      owed_total_q <= owed_total_q + OWE_W'(owned_resp_open) - OWE_W'(owned_resp_rec);
      recorded_q <= recorded_q + OWE_W'(owned_resp_rec) - OWE_W'(owned_resp_credit);
      slots_out_q <= slots_out_q + (owned_open ? (open_role == ROLE_RESPONDER ? OWE_W'(1) :
                                                  OWE_W'(2)) : '0) -
          (credit_valid ? OWE_W'(credit_count) : '0);
      if (owned_open && open_role == ROLE_INITIATOR) begin
        burst_seen_q[open_session] <= 1'b1;
      end
    end
  end

  // A responder record names a session that owes one, so no exchange gives two
  a_record_owned :
  assert property (owned_resp_rec |-> owed_q[owned_record.session] != '0);

  // An initiator record names a session that has opened a burst
  a_record_burst :
  assert property (owned_rec_fire && owned_record.role == ROLE_INITIATOR |->
                   burst_seen_q[owned_record.session]);

  // A responder slot comes back only after its record, so no exchange ends without one
  a_credit_recorded :
  assert property (owned_resp_credit |-> recorded_q != '0 || owned_resp_rec);

  // With every slot back, no record is owed
  a_all_recorded :
  assert property (slots_out_q == '0 |-> owed_total_q == '0 && recorded_q == '0);

  // Never more slots out than the matcher has
  a_slots_out :
  assert property (32'(slots_out_q) <= XCHG_SLOTS);

  // A pass writes at most one burst row
  a_one_burst_row :
  assert property (s2_act |-> !(row0_write && row1_write));

  // A timeout check enters empty stages
  a_timeout_alone :
  assert property (take_timeout |-> !pipe_busy);

  // A waiting frame keeps the RX port closed
  a_frame_rx :
  assert property (frame_wait |-> !rx_ready);

  // An abort of the frame's session discards the frame, and its burst never ends under it
  a_frame_abort :
  assert property (abort_ready && frame_wait && r2_session == frame_session |=> !frame_wait);
  a_frame_burst_end :
  assert property (out_valid && out_kind == OUT_BURST_END |->
                   !(frame_wait && out_session == frame_session));

  // Sweep checks and timeout ends
  // Every waiting slot is checked again within CHECK_GAP cycles of its last check or stamp.
  // A shadow count of whole cycles since the stamp shows a slot that outlives its timeout by
  // more than three ticks and one round of checks, which is what a wrapped 8-bit age would do.
  // A slot stamped under other timeouts than the current ones is left out, because a change
  // of either timeout shifts the expiry of slots already waiting.
  localparam int unsigned CHECK_GAP = 336;
  localparam int unsigned END_SLACK = 340;
  localparam int unsigned GAP_W = 10;
  localparam int unsigned SHADOW_W = 32;

  logic [XCHG_SLOTS-1:0] waiting;
  logic [XCHG_SLOTS-1:0] checked;
  logic [XCHG_SLOTS-1:0] stamped;
  logic [GAP_W-1:0] gap_q[XCHG_SLOTS];
  logic [SHADOW_W-1:0] shadow_q[XCHG_SLOTS];
  logic [XCHG_SLOTS-1:0] same_cfg_q;
  logic cfg_moved;
  logic [SHADOW_W-1:0] xchg_bound;
  logic [SHADOW_W-1:0] report_bound;

  // Find the tick shift of a timeout, at least 2, that brings it below 128
  function automatic int unsigned tick_shift(logic [TIMER_W-1:0] timeout);
    int unsigned shift;
    shift = 2;
    while ((32'(timeout) >> shift) >= 128) begin
      shift++;
    end
    return shift;
  endfunction

  assign xchg_bound = SHADOW_W'(xchg_timeout) + (SHADOW_W'(3) << tick_shift(
      xchg_timeout
  )) + SHADOW_W'(END_SLACK);
  assign report_bound = SHADOW_W'(report_timeout) + (SHADOW_W'(3) << tick_shift(
      report_timeout
  )) + SHADOW_W'(END_SLACK);
  assign cfg_moved = xchg_timeout != $past(xchg_timeout) || report_timeout != $past(report_timeout);

  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      waiting[i] = flags.present[i] && !flags.ended[i] &&
          (shadow_row[i].xstate == XS_WAIT || shadow_row[i].xstate == XS_REPORT);
      checked[i] = take_timeout && timeout_slot == SLOT_W'(i);
      stamped[i] = s2_act && stamp_load && s2_target == SLOT_W'(i);
    end
  end

  always_ff @(posedge clk) begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (!rst_n || !waiting[i] || checked[i] || stamped[i]) begin
        gap_q[i] <= '0;
      end else if (gap_q[i] != '1) begin
        gap_q[i] <= gap_q[i] + 1'b1;
      end
      if (!rst_n || stamped[i]) begin
        shadow_q[i] <= '0;
      end else if (shadow_q[i] != '1) begin
        shadow_q[i] <= shadow_q[i] + 1'b1;
      end
      if (!rst_n || stamped[i]) begin
        same_cfg_q[i] <= 1'b1;
      end else if (cfg_moved) begin
        same_cfg_q[i] <= 1'b0;
      end
    end
  end

  for (genvar i = 0; i < XCHG_SLOTS; i++) begin : g_sweep
    a_check_gap :
    assert property (32'(gap_q[i]) <= CHECK_GAP);
    a_wait_ends :
    assert property (!(waiting[i] && shadow_row[i].xstate == XS_WAIT && same_cfg_q[i] &&
                       shadow_q[i] > xchg_bound));
    a_report_ends :
    assert property (!(waiting[i] && shadow_row[i].xstate == XS_REPORT && same_cfg_q[i] &&
                       shadow_q[i] > report_bound));
  end

endmodule

bind swr_matcher swr_matcher_chk u_matcher_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .sweep_busy     (sweep_busy),
    .txd_ready      (txdone.ready),
    .rx_ready       (rx.ready),
    .rec_valid      (rec.valid),
    .rec_ready      (rec.ready),
    .rec_data       (rec_record),
    .avg_valid      (avg.valid),
    .avg_ready      (avg.ready),
    .avg_data       (avg_value),
    .avg_floor_valid(avg_floor_valid),
    .out_valid      (xchg.out_valid),
    .out_ready      (xchg.out_ready),
    .out_session    (xchg.out_session),
    .out_token      (xchg.out_token),
    .out_kind       (xchg.out_kind),
    .req_valid      (ftab.req_valid),
    .req_ready      (ftab.req_ready),
    .req_tag        (ftab.req_tag),
    .req_slot       (ftab.req_slot),
    .credit_valid   (xchg.credit_valid),
    .credit_count   (xchg.credit_count),
    .credit_records (xchg.credit_records),
    .open_valid     (xchg.open_valid),
    .open_drop      (open_drop),
    .queue_write    (queue_we),
    .queue_full     (queue_full),
    .abort_valid    (xchg.abort_valid),
    .abort_ready    (xchg.abort_ready),
    .close_valid    (xchg.close_valid),
    .close_ready    (xchg.close_ready),
    .pipe_busy      (pipe_busy),
    .s2_act         (s2_act),
    .r2_cmd         (r2_cmd),
    .r2_session     (slot_first(r2_cmd.pass) ? r2_row_a.session : r2_cmd.session),
    .r2_entry       (r2_entry),
    .flags          (flags),
    .rx_held        (u_slots.rx_held_q),
    .burst_flags    (burst_flags),
    .burst_used     (burst_used),
    .s2_write       (s2_write),
    .s2_target      (s2_target),
    .s2_row         (s2_row),
    .row0_write     (s2_row0_write),
    .row1_write     (s2_row1_write),
    .take_timeout   (take_timeout),
    .timeout_slot   (timeout_slot),
    .stamp_load     (s2_stamped),
    .xchg_timeout   (cfg.xchg_timeout),
    .report_timeout (cfg.report_timeout),
    .frame_wait     (frame_wait),
    .frame_session  (u_issue.frame_session),
    .open_session   (xchg.open_session),
    .open_role      (xchg.open_role),
    .open_retry     (xchg.open_retry),
    .rec_port       (rec.data),
    .follow_take    (take_rx && rx_event.fu_valid),
    .follow_busy    (fu_busy),
    .floor_hit      (u_emit.floor_hit),
    .acc_done       (acc_done)
);
