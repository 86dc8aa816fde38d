// Matcher slot words, flags and claims

module swr_matcher_slots
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic clk,
    input logic rst_n,

    // Stage 2's step
    input logic s2_write,
    input logic [XCHG_SLOTS-1:0] s2_target_hot,
    input slot_write_t s2_put,
    /* verilator lint_off UNUSEDSIGNAL */  // delivery and claim fields are not written this way
    input mslot_t s2_slot,
    /* verilator lint_on UNUSEDSIGNAL */
    input claim_op_t s2_tx_op,
    input claim_op_t s2_rx_op,
    input logic [XCHG_SLOTS-1:0] s2_busy_set,
    input logic s2_eval,
    input logic take_eval,
    input slot_t eval_pick,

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

    output mslot_t [XCHG_SLOTS-1:0] slot_q,
    output logic [XCHG_SLOTS-1:0] busy_q,
    output logic [XCHG_SLOTS-1:0] eval_q,
    output logic retire,
    output slot_t retire_slot,
    output logic [BURSTS-1:0] burst_end
);

  // Slot words, written by stage 2 alone
  sword_t [XCHG_SLOTS-1:0] word_q;

  // Slot flags, each with its own set and clear
  logic [XCHG_SLOTS-1:0] busy_d;
  logic [XCHG_SLOTS-1:0] active_q;
  logic [XCHG_SLOTS-1:0] active_d;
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
  epoch_t [XCHG_SLOTS-1:0] epoch_q;
  logic epoch_write;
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

  // Retirement
  logic [XCHG_SLOTS-1:0] retire_want;
  logic [XCHG_SLOTS-1:0] retire_free;
  logic [XCHG_SLOTS-1:0] retire_clear;

  // Assemble the slots from their words and flags
  // A slot reads as free until stage 2 has written its exchange and set busy.
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      slot_q[i].busy = busy_q[i];
      slot_q[i].primary = busy_q[i] && word_q[i].primary;
      slot_q[i].member = busy_q[i] && word_q[i].member;
      slot_q[i].partner = word_q[i].partner;
      slot_q[i].burst = word_q[i].burst;
      slot_q[i].xstate = (busy_q[i] && active_q[i]) ? word_q[i].xstate : XS_FREE;
      slot_q[i].request = word_q[i].request;
      slot_q[i].status = word_q[i].status;
      slot_q[i].session = word_q[i].session;
      slot_q[i].gen = word_q[i].gen;
      slot_q[i].role = word_q[i].role;
      slot_q[i].token = word_q[i].token;
      slot_q[i].can_retry = word_q[i].can_retry;
      slot_q[i].retries = word_q[i].retries;
      slot_q[i].txd_seen = word_q[i].txd_seen;
      slot_q[i].rx_seen = word_q[i].rx_seen;
      slot_q[i].report_seen = word_q[i].report_seen;
      slot_q[i].local_done = word_q[i].local_done;
      slot_q[i].tx.state = tx_state_q[i];
      slot_q[i].tx.tag = word_q[i].tx_tag;
      slot_q[i].tx.early = tx_early_q[i];
      slot_q[i].tx.joined = tx_joined_q[i];
      slot_q[i].tx.ok = tx_ok_q[i];
      slot_q[i].rx.state = rx_state_q[i];
      slot_q[i].rx.tag = rx_held_q[i] ? word_q[i].cancel_tag : word_q[i].rx_tag;
      slot_q[i].rx.early = rx_early_q[i];
      slot_q[i].rx.joined = rx_joined_q[i];
      slot_q[i].rx.ok = rx_ok_q[i];
      slot_q[i].rx_held = rx_held_q[i];
      slot_q[i].rx_held_tag = word_q[i].rx_tag;
      slot_q[i].epoch = epoch_q[i];
      slot_q[i].step = step_q[i];
      slot_q[i].rec_pend = rec_pend_q[i];
      slot_q[i].acc_pend = acc_pend_q[i];
      slot_q[i].avg_pend = avg_pend_q[i];
      slot_q[i].out_pend = out_pend_q[i];
      slot_q[i].finish = busy_q[i] && word_q[i].finish;
    end
  end

  // Find the claim a join answer belongs to
  // An answer shown before its claim was taken belongs to an older claim, such as the late
  // answer of a cancelled claim with the same tag, so it neither joins nor voids the claim.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // only the claim fields are read
    mslot_t answered;
    /* verilator lint_on UNUSEDSIGNAL */
    answered = slot_q[rsp.slot];
    locked_tx = (req_valid && req_is_tx && req_slot == rsp.slot) || picked_tx[rsp.slot];
    locked_rx = (req_valid && !req_is_tx && req_slot == rsp.slot) || picked_rx[rsp.slot];
    sent_tx = !(req_valid && req_is_tx && req_slot == rsp.slot && !req_cancel) &&
        !answered.tx.early;
    sent_rx = !(req_valid && !req_is_tx && req_slot == rsp.slot && !req_cancel) &&
        !answered.rx.early;
    tx_hit = answered.tx.tag == rsp.tag && sent_tx &&
        (answered.tx.state == CL_OUT || answered.tx.state == CL_CANCEL);
    rx_hit = answered.rx.tag == rsp.tag && sent_rx &&
        (answered.rx.state == CL_OUT || answered.rx.state == CL_CANCEL);
    tx_join = tx_hit && answered.tx.state == CL_OUT && answered.xstate != XS_END;
    rx_join = !tx_hit && rx_hit && answered.rx.state == CL_OUT && answered.xstate != XS_END;
  end

  // Keep the epoch of a slot's first join to compare at the second
  assign epoch_write = rsp_take && ((tx_join && !slot_q[rsp.slot].rx.joined) ||
      (rx_join && !slot_q[rsp.slot].tx.joined));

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

  // Apply a claim change to the slot's own state, which keeps the choice of the slot
  // off this path
  function automatic claim_e claim_after(claim_op_t op, claim_e own);
    case (op)
      CLAIM_ASK:    return CL_REQ;
      CLAIM_CANCEL: return cancel_claim(own);
      CLAIM_CLEAR:  return CL_NONE;
      default:      return own;
    endcase
  endfunction

  assign s2_we = {XCHG_SLOTS{s2_write}} & s2_target_hot;

  // Retire one finished slot
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      retire_want[i] = busy_q[i] && slot_q[i].xstate == XS_END && !rec_pend_q[i] &&
          !acc_pend_q[i] && !avg_pend_q[i] && !out_pend_q[i] &&
          tx_state_q[i] == CL_NONE && rx_state_q[i] == CL_NONE;
    end
    retire = |retire_want;
    retire_slot = lowest(retire_want);
    retire_free = '0;
    retire_clear = '0;
    if (retire) begin
      retire_clear = hot(retire_slot);
      if (slot_q[retire_slot].finish) begin
        retire_free = hot(retire_slot) | hot(word_q[retire_slot].partner);
      end else if (!slot_q[retire_slot].member) begin
        retire_free = hot(retire_slot);
      end
    end
  end

  // Apply the clears before the sets, so that a set wins
  always_comb begin
    busy_d = busy_q & ~retire_free;
    active_d = active_q & ~retire_clear & ~retire_free;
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
          step_d[rsp.slot] = slot_q[rsp.slot].rx.joined && epoch_q[rsp.slot] != rsp.epoch;
          eval_pre[rsp.slot] = 1'b1;
        end
      end else if (rx_hit) begin
        if (rx_join) begin
          rx_joined_d[rsp.slot] = 1'b1;
          rx_ok_d[rsp.slot] = rsp.status == MEAS_DONE;
          step_d[rsp.slot] = slot_q[rsp.slot].tx.joined && epoch_q[rsp.slot] != rsp.epoch;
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
      if (rec_done[i] && HAS_INITIATOR && needs_avg(slot_q[i])) begin
        acc_pend_d[i] = 1'b1;
      end
    end

    // Apply the stage-2 step
    // A step that restarts the joins clears them even against an answer in the same cycle,
    // because it decided on the slot before that answer.
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (s2_we[i]) begin
        if (s2_put.xstate) begin
          active_d[i] = s2_slot.xstate != XS_FREE;
        end
        if (s2_put.rec_pend && s2_slot.rec_pend) begin
          rec_pend_d[i] = 1'b1;
        end
        if (s2_put.out_pend && s2_slot.out_pend) begin
          out_pend_d[i] = 1'b1;
        end
        if (s2_put.tx_joined) begin
          tx_joined_d[i] = s2_slot.tx.joined;
        end
        if (s2_put.tx_ok) begin
          tx_ok_d[i] = s2_slot.tx.ok;
        end
        if (s2_put.rx_joined) begin
          rx_joined_d[i] = s2_slot.rx.joined;
        end
        if (s2_put.rx_ok) begin
          rx_ok_d[i] = s2_slot.rx.ok;
        end
      end
    end
    busy_d = busy_d | s2_busy_set;

    // Queue slot checks
    if (take_eval) begin
      eval_d[eval_pick] = 1'b0;
    end
    eval_d = eval_d | eval_pre;
    eval_d = eval_d | ({XCHG_SLOTS{s2_eval}} & s2_target_hot);
    if (retire && slot_q[retire_slot].member && !slot_q[retire_slot].finish) begin
      eval_d[slot_q[retire_slot].primary?retire_slot : word_q[retire_slot].partner] = 1'b1;
    end
  end

  // Write the slot words, one slot a step and each field group under its own enable
  // The words are not reset, because a slot reads as free until stage 2 writes it.
  always_ff @(posedge clk) begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (s2_we[i]) begin
        if (s2_put.primary) begin
          word_q[i].primary <= s2_slot.primary;
        end
        if (s2_put.member) begin
          word_q[i].member <= s2_slot.member;
        end
        if (s2_put.partner) begin
          word_q[i].partner <= s2_slot.partner;
        end
        if (s2_put.burst) begin
          word_q[i].burst <= s2_slot.burst;
        end
        if (s2_put.xstate) begin
          word_q[i].xstate <= s2_slot.xstate;
        end
        if (s2_put.request) begin
          word_q[i].request <= s2_slot.request;
        end
        if (s2_put.status) begin
          word_q[i].status <= s2_slot.status;
        end
        if (s2_put.session) begin
          word_q[i].session <= s2_slot.session;
        end
        if (s2_put.gen) begin
          word_q[i].gen <= s2_slot.gen;
        end
        if (s2_put.role) begin
          word_q[i].role <= s2_slot.role;
        end
        if (s2_put.token) begin
          word_q[i].token <= s2_slot.token;
        end
        if (s2_put.can_retry) begin
          word_q[i].can_retry <= s2_slot.can_retry;
        end
        if (s2_put.retries) begin
          word_q[i].retries <= s2_slot.retries;
        end
        if (s2_put.txd_seen) begin
          word_q[i].txd_seen <= s2_slot.txd_seen;
        end
        if (s2_put.rx_seen) begin
          word_q[i].rx_seen <= s2_slot.rx_seen;
        end
        if (s2_put.report_seen) begin
          word_q[i].report_seen <= s2_slot.report_seen;
        end
        if (s2_put.local_done) begin
          word_q[i].local_done <= s2_slot.local_done;
        end
        if (s2_put.tx_tag) begin
          word_q[i].tx_tag <= s2_slot.tx.tag;
        end
        if (s2_put.rx_tag) begin
          word_q[i].rx_tag <= s2_slot.rx.tag;
        end
        // Keep the tag under cancel when a newer claim goes behind it
        if (s2_put.rx_tag && rx_behind[i] && !rx_held_pre[i]) begin
          word_q[i].cancel_tag <= word_q[i].rx_tag;
        end
        if (s2_put.finish) begin
          word_q[i].finish <= s2_slot.finish;
        end
      end
    end
  end

  // Register the flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
      active_q <= '0;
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
      active_q <= active_d;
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
      burst_end[k] = retire && slot_q[retire_slot].finish &&
          word_q[retire_slot].burst == BURST_W'(k);
    end
  end

endmodule
