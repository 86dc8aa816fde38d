// Matcher slot flags and claims

module swr_matcher_slots
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic clk,
    input logic rst_n,

    // Stage 2's act on one slot
    input logic s2_write,
    input slot_t s2_target,
    /* verilator lint_off UNUSEDSIGNAL */  // the flags take only the state and status
    input srow_t s2_row,
    /* verilator lint_on UNUSEDSIGNAL */
    input sflag_t s2_flag,
    input sflag_put_t s2_put,
    input claim_op_t s2_tx_op,
    input claim_op_t s2_rx_op,
    input logic s2_tx_tag_put,
    input tag_t s2_tx_tag,
    input logic s2_rx_tag_put,
    input tag_t s2_rx_tag,
    input logic s2_clear_tx,
    input logic s2_clear_rx,
    input logic s2_rec_set,
    input logic s2_out_set,
    input logic [XCHG_SLOTS-1:0] s2_busy_set,
    input logic s2_eval_set,
    input slot_t s2_eval_slot,
    input logic take_eval,
    input slot_t eval_pick,

    // Retirement pass, with the partner and burst entry from the slot's row
    input logic retire_act,
    input slot_t retire_slot,
    input slot_t retire_partner,
    input burst_t retire_burst,
    output logic [XCHG_SLOTS-1:0] retire_want,
    output logic credit_valid,
    output logic [1:0] credit_count,

    // Join requests and answers
    input logic req_valid,
    input slot_t req_slot,
    input logic req_done,
    input logic req_is_tx,
    input logic req_cancel,
    input logic [XCHG_SLOTS-1:0] picked_tx,
    input logic [XCHG_SLOTS-1:0] picked_rx,
    input logic rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // detection flags are not recorded
    input join_rsp_t rsp,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic rsp_take,
    output logic tx_join,
    output logic rx_join,
    output logic answer_unmatched,

    // Deliveries
    input logic [XCHG_SLOTS-1:0] rec_done,
    input logic [XCHG_SLOTS-1:0] acc_done,
    input logic [XCHG_SLOTS-1:0] avg_done,
    input logic [XCHG_SLOTS-1:0] out_done,

    output sflags_t flags,
    output tag_t [XCHG_SLOTS-1:0] tx_tag,
    output tag_t [XCHG_SLOTS-1:0] rx_tag,
    output logic [XCHG_SLOTS-1:0] eval_q,
    output logic [BURSTS-1:0] burst_end
);

  // One-bit fields that stage 2 writes
  sflag_t [XCHG_SLOTS-1:0] flag_q;
  logic [XCHG_SLOTS-1:0] busy_q;
  logic [XCHG_SLOTS-1:0] busy_d;
  logic [XCHG_SLOTS-1:0] present_q;
  logic [XCHG_SLOTS-1:0] present_d;
  logic [XCHG_SLOTS-1:0] ended_q;
  logic [XCHG_SLOTS-1:0] complete_q;

  // Claim tags, the tag under cancel and the epoch of the first join
  tag_t [XCHG_SLOTS-1:0] tx_tag_q;
  tag_t [XCHG_SLOTS-1:0] rx_tag_q;
  tag_t [XCHG_SLOTS-1:0] cancel_tag_q;
  epoch_t [XCHG_SLOTS-1:0] epoch_q;
  logic epoch_write;

  // Port flags, each with its own set and clear
  logic [XCHG_SLOTS-1:0] rec_pend_q;
  logic [XCHG_SLOTS-1:0] rec_pend_d;
  logic [XCHG_SLOTS-1:0] acc_pend_q;
  logic [XCHG_SLOTS-1:0] acc_pend_d;
  logic [XCHG_SLOTS-1:0] avg_pend_q;
  logic [XCHG_SLOTS-1:0] avg_pend_d;
  logic [XCHG_SLOTS-1:0] out_pend_q;
  logic [XCHG_SLOTS-1:0] out_pend_d;
  logic [XCHG_SLOTS-1:0] tx_early_q;
  logic [XCHG_SLOTS-1:0] tx_early_d;
  logic [XCHG_SLOTS-1:0] rx_early_q;
  logic [XCHG_SLOTS-1:0] rx_early_d;
  logic [XCHG_SLOTS-1:0] tx_joined_q;
  logic [XCHG_SLOTS-1:0] tx_joined_d;
  logic [XCHG_SLOTS-1:0] rx_joined_q;
  logic [XCHG_SLOTS-1:0] rx_joined_d;
  logic [XCHG_SLOTS-1:0] tx_ok_q;
  logic [XCHG_SLOTS-1:0] tx_ok_d;
  logic [XCHG_SLOTS-1:0] rx_ok_q;
  logic [XCHG_SLOTS-1:0] rx_ok_d;
  logic [XCHG_SLOTS-1:0] step_q;
  logic [XCHG_SLOTS-1:0] step_d;
  logic [XCHG_SLOTS-1:0] rx_held_q;
  logic [XCHG_SLOTS-1:0] rx_held_d;
  logic [XCHG_SLOTS-1:0] rx_behind;
  claim_e [XCHG_SLOTS-1:0] tx_state_q;
  claim_e [XCHG_SLOTS-1:0] tx_state_d;
  claim_e [XCHG_SLOTS-1:0] rx_state_q;
  claim_e [XCHG_SLOTS-1:0] rx_state_pre;
  claim_e [XCHG_SLOTS-1:0] rx_state_d;
  logic [XCHG_SLOTS-1:0] rx_held_pre;
  logic [XCHG_SLOTS-1:0] eval_d;
  logic [XCHG_SLOTS-1:0] eval_pre;
  logic [XCHG_SLOTS-1:0] s2_we;

  // Join answers
  logic locked_tx;
  logic locked_rx;
  logic sent_tx;
  logic sent_rx;
  logic tx_hit;
  logic rx_hit;
  logic answered_ended;
  claim_e answered_tx_state;
  claim_e answered_rx_state;

  // Retirement
  logic [XCHG_SLOTS-1:0] retire_free;
  logic [XCHG_SLOTS-1:0] retire_clear;

  // Show the flag vectors
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      flags.role[i] = flag_q[i].role;
      flags.request[i] = flag_q[i].request;
      flags.primary[i] = busy_q[i] && flag_q[i].primary;
      flags.member[i] = busy_q[i] && flag_q[i].member;
      flags.finish[i] = busy_q[i] && flag_q[i].finish;
      flags.can_retry[i] = flag_q[i].can_retry;
      flags.txd_seen[i] = flag_q[i].txd_seen;
      flags.rx_seen[i] = flag_q[i].rx_seen;
      flags.report_seen[i] = flag_q[i].report_seen;
      flags.local_done[i] = flag_q[i].local_done;
      rx_tag[i] = rx_held_q[i] ? cancel_tag_q[i] : rx_tag_q[i];
    end
    flags.busy = busy_q;
    flags.present = busy_q & present_q;
    flags.ended = busy_q & present_q & ended_q;
    flags.complete = complete_q;
    flags.tx_joined = tx_joined_q;
    flags.tx_ok = tx_ok_q;
    flags.rx_joined = rx_joined_q;
    flags.rx_ok = rx_ok_q;
    flags.step = step_q;
    flags.rec_pend = rec_pend_q;
    flags.acc_pend = acc_pend_q;
    flags.avg_pend = avg_pend_q;
    flags.out_pend = out_pend_q;
    flags.tx_state = tx_state_q;
    flags.rx_state = rx_state_q;
    tx_tag = tx_tag_q;
  end

  // Find the claim a join answer belongs to
  // An answer shown before its claim was taken belongs to an older claim, such as the late
  // answer of a cancelled claim with the same tag, so it neither joins nor voids the claim.
  assign answered_ended = flags.ended[rsp.slot];
  assign answered_tx_state = tx_state_q[rsp.slot];
  assign answered_rx_state = rx_state_q[rsp.slot];

  always_comb begin
    locked_tx = (req_valid && req_is_tx && req_slot == rsp.slot) || picked_tx[rsp.slot];
    locked_rx = (req_valid && !req_is_tx && req_slot == rsp.slot) || picked_rx[rsp.slot];
    sent_tx = !(req_valid && req_is_tx && req_slot == rsp.slot && !req_cancel) &&
        !tx_early_q[rsp.slot];
    sent_rx = !(req_valid && !req_is_tx && req_slot == rsp.slot && !req_cancel) &&
        !rx_early_q[rsp.slot];
    tx_hit = tx_tag_q[rsp.slot] == rsp.tag && sent_tx &&
        (answered_tx_state == CL_OUT || answered_tx_state == CL_CANCEL);
    rx_hit = rx_tag[rsp.slot] == rsp.tag && sent_rx &&
        (answered_rx_state == CL_OUT || answered_rx_state == CL_CANCEL);
    tx_join = tx_hit && answered_tx_state == CL_OUT && !answered_ended;
    rx_join = !tx_hit && rx_hit && answered_rx_state == CL_OUT && !answered_ended;
  end

  // Keep the epoch of a slot's first join to compare at the second
  assign epoch_write = rsp_take && ((tx_join && !rx_joined_q[rsp.slot]) ||
                                    (rx_join && !tx_joined_q[rsp.slot]));

  always_ff @(posedge clk) begin
    if (epoch_write) begin
      epoch_q[rsp.slot] <= rsp.epoch;
    end
  end

  // Claim states, moved by the request port, the join answers and stage 2
  always_comb begin
    tx_state_d   = tx_state_q;
    rx_state_pre = rx_state_q;
    rx_held_pre  = rx_held_q;

    // Move claims picked and sent by the request port
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (picked_tx[i] && tx_state_q[i] == CL_REQ) begin
        tx_state_d[i] = CL_OUT;
      end
      if (picked_rx[i] && rx_state_q[i] == CL_REQ) begin
        rx_state_pre[i] = CL_OUT;
      end
    end
    if (req_done && req_cancel) begin
      if (req_is_tx) begin
        tx_state_d[req_slot] = CL_NONE;
      end else begin
        release_rx(req_slot);
      end
    end

    // Settle the claim an answer hits
    if (rsp_take && tx_hit) begin
      if (tx_state_q[rsp.slot] == CL_OUT || !locked_tx) begin
        tx_state_d[rsp.slot] = CL_NONE;
      end
    end else if (rsp_take && rx_hit) begin
      if (rx_state_q[rsp.slot] == CL_OUT) begin
        rx_state_pre[rsp.slot] = CL_NONE;
      end else if (!locked_rx) begin
        release_rx(rsp.slot);
      end
    end

    // Apply the stage-2 step to its slot
    // An RX claim asked while the slot's cancel still waits is held behind it, because the
    // frame table must drop the old claim before it sees the new one.
    rx_state_d = rx_state_pre;
    rx_held_d  = rx_held_pre;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      rx_behind[i] = s2_rx_op == CLAIM_ASK && rx_state_pre[i] == CL_CANCEL;
      if (s2_we[i]) begin
        tx_state_d[i] = claim_after(s2_tx_op, tx_state_d[i]);
        rx_state_d[i] = rx_behind[i] ? CL_CANCEL : claim_after(s2_rx_op, rx_state_pre[i]);
        if (s2_rx_op != CLAIM_KEEP) begin
          rx_held_d[i] = rx_behind[i];
        end
      end
    end
  end

  // End an RX cancel, letting a claim held behind it go next
  function automatic void release_rx(slot_t index);
    if (rx_held_q[index]) begin
      rx_state_pre[index] = CL_REQ;
      rx_held_pre[index]  = 1'b0;
    end else begin
      rx_state_pre[index] = CL_NONE;
    end
  endfunction

  // Apply a claim change to the slot's own state
  function automatic claim_e claim_after(claim_op_t op, claim_e own);
    case (op)
      CLAIM_ASK:    return CL_REQ;
      CLAIM_CANCEL: return cancel_claim(own);
      CLAIM_CLEAR:  return CL_NONE;
      default:      return own;
    endcase
  endfunction

  assign s2_we = s2_write ? hot(s2_target) : '0;

  // Find the slots that may retire, and retire the one the pass names
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      retire_want[i] = flags.ended[i] && !rec_pend_q[i] && !acc_pend_q[i] && !avg_pend_q[i] &&
          !out_pend_q[i] && tx_state_q[i] == CL_NONE && rx_state_q[i] == CL_NONE;
    end
    retire_free  = '0;
    retire_clear = '0;
    if (retire_act) begin
      retire_clear = hot(retire_slot);
      if (flags.finish[retire_slot]) begin
        retire_free = hot(retire_slot) | hot(retire_partner);
      end else if (!flags.member[retire_slot]) begin
        retire_free = hot(retire_slot);
      end
    end
  end

  // Return one credit for a responder slot and two for a burst
  assign credit_valid = retire_act && (flags.finish[retire_slot] || !flags.member[retire_slot]);
  assign credit_count = !retire_act ? 2'd0 : flags.finish[retire_slot] ? 2'd2 :
      !flags.member[retire_slot] ? 2'd1 : 2'd0;

  // Apply the clears before the sets, so that a set wins
  always_comb begin
    busy_d = busy_q & ~retire_free;
    present_d = present_q & ~retire_clear & ~retire_free;
    rec_pend_d = rec_pend_q & ~rec_done;
    acc_pend_d = acc_pend_q & ~acc_done;
    avg_pend_d = avg_pend_q & ~rec_done;
    out_pend_d = out_pend_q & ~out_done;
    tx_early_d = tx_early_q & ~retire_clear;
    rx_early_d = rx_early_q & ~retire_clear;
    tx_joined_d = tx_joined_q & ~retire_clear;
    rx_joined_d = rx_joined_q & ~retire_clear;
    tx_ok_d = tx_ok_q;
    rx_ok_d = rx_ok_q;
    step_d = step_q;
    eval_d = eval_q;
    eval_pre = '0;

    // Mark a claim taken while an answer waits, until an answer is taken
    if (rsp_take) begin
      tx_early_d = '0;
      rx_early_d = '0;
    end
    if (req_done && !req_cancel) begin
      if (req_is_tx) begin
        tx_early_d[req_slot] = rsp_valid && !rsp_take;
      end else begin
        rx_early_d[req_slot] = rsp_valid && !rsp_take;
      end
    end

    // Take join answers
    answer_unmatched = 1'b0;
    if (rsp_take) begin
      if (tx_hit) begin
        if (tx_join) begin
          tx_joined_d[rsp.slot] = 1'b1;
          tx_ok_d[rsp.slot] = rsp.status == MEAS_TX;
          step_d[rsp.slot] = rx_joined_q[rsp.slot] && epoch_q[rsp.slot] != rsp.epoch;
          eval_pre[rsp.slot] = 1'b1;
        end
      end else if (rx_hit) begin
        if (rx_join) begin
          rx_joined_d[rsp.slot] = 1'b1;
          rx_ok_d[rsp.slot] = rsp.status == MEAS_DONE;
          step_d[rsp.slot] = tx_joined_q[rsp.slot] && epoch_q[rsp.slot] != rsp.epoch;
          eval_pre[rsp.slot] = 1'b1;
        end
      end else begin
        answer_unmatched = 1'b1;
      end
    end

    // Pass deliveries down the chain
    // An averaged exchange marks its transfer in avg_pend until its record leaves, and then
    // waits in acc_pend for the host to accept the record.
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (avg_done[i]) begin
        avg_pend_d[i] = 1'b1;
      end
      if (rec_done[i] && HAS_INITIATOR && flag_q[i].role == ROLE_INITIATOR &&
          !flag_q[i].request && !flags.finish[i]) begin
        acc_pend_d[i] = 1'b1;
      end
    end

    // Apply the stage-2 step
    // A step that restarts the joins clears them even against an answer in the same cycle,
    // because it decided on the slot before that answer.
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (s2_we[i]) begin
        present_d[i] = s2_row.xstate != XS_FREE;
        if (s2_rec_set) begin
          rec_pend_d[i] = 1'b1;
        end
        if (s2_out_set) begin
          out_pend_d[i] = 1'b1;
        end
        if (s2_clear_tx) begin
          tx_joined_d[i] = 1'b0;
          tx_ok_d[i] = 1'b0;
        end
        if (s2_clear_rx) begin
          rx_joined_d[i] = 1'b0;
          rx_ok_d[i] = 1'b0;
        end
      end
    end
    busy_d = busy_d | s2_busy_set;

    // Queue slot checks
    if (take_eval) begin
      eval_d[eval_pick] = 1'b0;
    end
    eval_d = eval_d | eval_pre;
    if (s2_eval_set) begin
      eval_d[s2_eval_slot] = 1'b1;
    end
    if (retire_act && flags.member[retire_slot] && !flags.finish[retire_slot]) begin
      eval_d[flags.primary[retire_slot]?retire_slot : retire_partner] = 1'b1;
    end
  end

  // Write the one-bit fields, the end state and the tags of the slot stage 2 acts on
  // These are not reset, because a slot reads as free until stage 2 writes it.
  always_ff @(posedge clk) begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (s2_we[i]) begin
        ended_q[i] <= s2_row.xstate == XS_END;
        complete_q[i] <= s2_row.xstate == XS_END && s2_row.status == XST_COMPLETE &&
            (s2_put.role ? s2_flag.role : flag_q[i].role) == ROLE_RESPONDER;
        if (s2_put.role) begin
          flag_q[i].role <= s2_flag.role;
        end
        if (s2_put.request) begin
          flag_q[i].request <= s2_flag.request;
        end
        if (s2_put.primary) begin
          flag_q[i].primary <= s2_flag.primary;
        end
        if (s2_put.member) begin
          flag_q[i].member <= s2_flag.member;
        end
        if (s2_put.finish) begin
          flag_q[i].finish <= s2_flag.finish;
        end
        if (s2_put.can_retry) begin
          flag_q[i].can_retry <= s2_flag.can_retry;
        end
        if (s2_put.txd_seen) begin
          flag_q[i].txd_seen <= s2_flag.txd_seen;
        end
        if (s2_put.rx_seen) begin
          flag_q[i].rx_seen <= s2_flag.rx_seen;
        end
        if (s2_put.report_seen) begin
          flag_q[i].report_seen <= s2_flag.report_seen;
        end
        if (s2_put.local_done) begin
          flag_q[i].local_done <= s2_flag.local_done;
        end
        if (s2_tx_tag_put) begin
          tx_tag_q[i] <= s2_tx_tag;
        end
        if (s2_rx_tag_put) begin
          rx_tag_q[i] <= s2_rx_tag;
        end
        // Keep the tag under cancel when a newer claim goes behind it
        // The registered claim state is used, which also copies the tag when an answer ends the
        // cancel in the same cycle, and the copy is then never read.
        if (s2_rx_tag_put && s2_rx_op == CLAIM_ASK && rx_state_q[i] == CL_CANCEL &&
            !rx_held_q[i]) begin
          cancel_tag_q[i] <= rx_tag_q[i];
        end
      end
    end
  end

  // Register the port flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      present_q <= '0;
      rec_pend_q <= '0;
      acc_pend_q <= '0;
      avg_pend_q <= '0;
      out_pend_q <= '0;
      tx_early_q <= '0;
      rx_early_q <= '0;
      tx_joined_q <= '0;
      rx_joined_q <= '0;
      rx_held_q <= '0;
      eval_q <= '0;
      for (int i = 0; i < XCHG_SLOTS; i++) begin
        tx_state_q[i] <= CL_NONE;
        rx_state_q[i] <= CL_NONE;
      end
    end else begin
      busy_q <= busy_d;
      present_q <= present_d;
      rec_pend_q <= rec_pend_d;
      acc_pend_q <= acc_pend_d;
      avg_pend_q <= avg_pend_d;
      out_pend_q <= out_pend_d;
      tx_early_q <= tx_early_d;
      rx_early_q <= rx_early_d;
      tx_joined_q <= tx_joined_d;
      rx_joined_q <= rx_joined_d;
      rx_held_q <= rx_held_d;
      eval_q <= eval_d;
      tx_state_q <= tx_state_d;
      rx_state_q <= rx_state_d;
    end
  end

  // The valid bits and the step are read only with their joined bit
  always_ff @(posedge clk) begin
    tx_ok_q <= tx_ok_d;
    rx_ok_q <= rx_ok_d;
    step_q  <= step_d;
  end

  // Free burst entries as their burst's last slot retires
  always_comb begin
    for (int k = 0; k < BURSTS; k++) begin
      burst_end[k] = retire_act && flags.finish[retire_slot] && retire_burst == BURST_W'(k);
    end
  end

endmodule
