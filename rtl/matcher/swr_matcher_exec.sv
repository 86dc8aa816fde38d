// Matcher stage 2 decision

module swr_matcher_exec
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic valid,
    input logic phase,
    input cmd_t command_in,
    input entry_t entry_in,
    input mslot_t [XCHG_SLOTS-1:0] slot_q,
    input mslot_t [XCHG_SLOTS-1:0] slot_in,
    input mdata_t [XCHG_SLOTS-1:0] data_q,
    output mslot_t [XCHG_SLOTS-1:0] slot_out,
    output logic [XCHG_SLOTS-1:0] refresh,
    output logic [XCHG_SLOTS-1:0] fu_write,
    output entry_t entry_out,
    output logic [XCHG_SLOTS-1:0] eval_set,
    output bump_t bump,
    output logic stall,
    output logic abort_done,
    output logic close_done
);

  // Decide one command against the registered slots
  always_comb begin
    entry_t entry;
    /* verilator lint_off UNUSEDSIGNAL */  // follow-up stamps are written by the caller
    cmd_t   command;
    /* verilator lint_on UNUSEDSIGNAL */
    slot_t  x;
    slot_t  r0;
    slot_t  r1;
    slot_t  primary;
    slot_t  lane;
    logic   x_ok;
    logic   r0_ok;
    logic   r1_ok;
    logic   b_ok;
    logic   hit0;
    logic   hit1;
    logic   accept;
    logic   lane_ok;
    logic   lane_primary;
    logic   primary_free;
    logic   partner_free;
    slot_t  partner;

    slot_out = slot_in;
    refresh = '0;
    fu_write = '0;
    eval_set = '0;
    bump = '0;
    stall = 1'b0;
    abort_done = 1'b0;
    close_done = 1'b0;
    entry = entry_in;
    command = command_in;

    x = entry.xslot;
    r0 = entry.rslot0;
    r1 = entry.rslot1;
    primary = entry.bslot;
    x_ok = entry.xv && slot_q[x].busy && slot_q[x].session == command.session;
    r0_ok = entry.rv0 && slot_q[r0].busy && slot_q[r0].session == command.session;
    r1_ok = entry.rv1 && slot_q[r1].busy && slot_q[r1].session == command.session;
    b_ok = entry.bv && slot_q[primary].busy && slot_q[primary].primary &&
        slot_q[primary].session == command.session;
    hit0 = 1'b0;
    hit1 = 1'b0;
    accept = 1'b0;
    lane = '0;
    lane_ok = 1'b0;
    lane_primary = 1'b0;
    primary_free = 1'b0;
    partner_free = 1'b0;
    partner = '0;

    if (valid) begin
      case (command.kind)
        CMD_OPEN: begin
          if (!command.retry) begin
            if (entry.xv) begin
              bump.protocol = 1'b1;
            end
            entry.xv = 1'b1;
            entry.xslot = command.slot;
            if (command.burst) begin
              entry.bv = 1'b1;
              entry.bslot = command.slot;
            end
          end else if (x_ok && slot_q[x].xstate == XS_RETRY) begin
            slot_out[x].xstate = XS_WAIT;
            slot_out[x].token = command.token;
            slot_out[x].retries_left = command.retries_left;
            slot_out[x].retries = slot_q[x].retries + 1'b1;
            slot_out[x].txd_seen = 1'b0;
            slot_out[x].rx_seen = 1'b0;
            slot_out[x].tx.joined = 1'b0;
            slot_out[x].rx.joined = 1'b0;
            refresh[x] = 1'b1;
            slot_out[x].expired = 1'b0;
            if (slot_q[x].request) begin
              slot_out[x].b_token = command.token;
            end
          end else begin
            bump.protocol = 1'b1;
          end
        end

        CMD_TXD: begin
          if (command.event_kind[0] == TXK_FRAME) begin
            if (x_ok && slot_q[x].xstate == XS_WAIT && slot_q[x].token == command.token &&
                !slot_q[x].txd_seen) begin
              refresh[x] = 1'b1;
              slot_out[x].expired = 1'b0;
              if (command.status == TXS_ACKED) begin
                slot_out[x].txd_seen = 1'b1;
                if (slot_q[x].request) begin
                  slot_out[x].xstate = XS_FREE;
                  slot_out[x].request = 1'b0;
                  slot_out[x].b_live = 1'b1;
                  entry.xv = 1'b0;
                  eval_set[x] = 1'b1;
                end else begin
                  slot_out[x].tx.state = CL_REQ;
                  slot_out[x].tx.tag   = command.tag;
                end
              end else if (command.status == TXS_SENT) begin
                bump.protocol = 1'b1;
              end else begin
                slot_out[x].rx_seen   = 1'b0;
                slot_out[x].rx.joined = 1'b0;
                slot_out[x].rx.state  = cancel_claim(slot_out[x].rx.state);
                if (slot_q[x].retries_left != '0) begin
                  slot_out[x].xstate   = XS_RETRY;
                  slot_out[x].out_pend = 1'b1;
                  slot_out[x].out_kind = OUT_RETRY;
                  slot_out[x].out_fu   = 1'b0;
                end else begin
                  end_slot(x, XST_FAILED, !slot_q[x].request);
                  if (slot_q[x].request) begin
                    slot_out[x].b_closed = 1'b1;
                  end
                  entry.xv   = 1'b0;
                  entry.last = slot_q[x].token;
                end
              end
            end else begin
              count_class(command.token, x_ok ? slot_q[x].token : entry.last);
            end
          end else if (HAS_INITIATOR) begin
            hit0 = r0_ok && slot_q[r0].xstate == XS_WAIT && slot_q[r0].token == command.token &&
                !slot_q[r0].txd_seen;
            hit1 = r1_ok && slot_q[r1].xstate == XS_WAIT && slot_q[r1].token == command.token &&
                !slot_q[r1].txd_seen;
            if (hit0 || hit1) begin
              lane = hit0 ? r0 : r1;
              refresh[lane] = 1'b1;
              slot_out[lane].expired = 1'b0;
              if (command.status == TXS_SENT) begin
                slot_out[lane].txd_seen = 1'b1;
                slot_out[lane].tx.state = CL_REQ;
                slot_out[lane].tx.tag   = command.tag;
              end else begin
                end_slot(lane, XST_FAILED, 1'b1);
                drop_reference(entry, lane);
                entry.last = slot_q[lane].token;
              end
            end else if (b_ok && command.status == TXS_SENT && slot_q[primary].b_live &&
                         !slot_q[primary].b_closed &&
                         (slot_q[primary].b_count == '0 ||
                          classify(
                    command.token, slot_q[primary].b_newest
                ) == TC_NEWER)) begin
              // Keep an acknowledgment that overtook its frame until the frame opens
              slot_out[primary].b_ack_valid = 1'b1;
              slot_out[primary].b_ack_token = command.token;
              slot_out[primary].b_ack_tag   = command.tag;
            end else begin
              count_class(command.token, entry.last);
            end
          end else begin
            bump.protocol = 1'b1;
          end
        end

        CMD_RX: begin
          if (command.event_kind == RXK_RESPONSE) begin
            if (x_ok && slot_q[x].xstate == XS_WAIT && slot_q[x].role == ROLE_RESPONDER &&
                slot_q[x].token == command.token && !slot_q[x].rx_seen) begin
              slot_out[x].rx_seen = 1'b1;
              slot_out[x].rx.state = CL_REQ;
              slot_out[x].rx.tag = command.tag;
              refresh[x] = 1'b1;
              slot_out[x].expired = 1'b0;
            end else begin
              count_class(command.token, x_ok ? slot_q[x].token : entry.last);
            end
          end else if (!HAS_INITIATOR) begin
            bump.no_burst = 1'b1;
          end else begin
            // Follow-up first, once
            // A frame that brought a follow-up holds stage 2 for one cycle and opens its lane
            // in phase 1, so the lane choice never waits on the follow-up match.
            if (command.fu_valid && !phase) begin
              hit0 = r0_ok && (slot_q[r0].xstate == XS_WAIT || slot_q[r0].xstate == XS_REPORT) &&
                  slot_q[r0].token == command.fu_token && !slot_q[r0].report_seen;
              hit1 = r1_ok && (slot_q[r1].xstate == XS_WAIT || slot_q[r1].xstate == XS_REPORT) &&
                  slot_q[r1].token == command.fu_token && !slot_q[r1].report_seen;
              if (hit0 || hit1) begin
                lane = hit0 ? r0 : r1;
                slot_out[lane].report_seen = 1'b1;
                fu_write[lane] = 1'b1;
                if (slot_q[lane].xstate == XS_REPORT) begin
                  end_slot(lane, XST_COMPLETE, 1'b0);
                  drop_reference(entry, lane);
                  entry.last = slot_q[lane].token;
                end
              end else begin
                count_class(command.fu_token, entry.last);
              end
              if (command.event_kind == RXK_FRAME) begin
                stall = 1'b1;
              end
            end else if (command.event_kind == RXK_FRAME) begin
              // Then the frame opens an exchange
              accept = b_ok && slot_q[primary].b_live && !slot_q[primary].b_closed &&
                  slot_q[primary].b_count < slot_q[primary].b_limit;
              if (!accept) begin
                bump.no_burst = 1'b1;
              end else if ((slot_q[primary].b_count != '0 &&
                            command.token == slot_q[primary].b_newest) ||
                           (entry.rv0 && slot_q[entry.rslot0].token == command.token) ||
                           (entry.rv1 && slot_q[entry.rslot1].token == command.token)) begin
                bump.duplicate = 1'b1;
              end else begin
                if (entry.rv0 && entry.rv1) begin
                  end_slot(entry.rslot0, XST_NO_REPORT, 1'b1);
                  entry.last = slot_q[entry.rslot0].token;
                  drop_reference(entry, entry.rslot0);
                end
                primary_free = slot_q[primary].xstate == XS_FREE;
                partner = slot_q[primary].partner;
                partner_free = slot_q[partner].xstate == XS_FREE;
                lane_primary = entry.rv0 ? entry.rslot0 != primary : primary_free;
                lane = lane_primary ? primary : partner;
                lane_ok = lane_primary ? primary_free : partner_free;
                if (!lane_ok) begin
                  stall = 1'b1;
                end else begin
                  open_lane(lane, primary, command.token, command.tag);
                  slot_out[primary].b_ack_valid = 1'b0;
                  if (slot_q[primary].b_ack_valid && slot_q[primary].b_ack_token == command.token) begin
                    slot_out[lane].txd_seen = 1'b1;
                    slot_out[lane].tx.state = CL_REQ;
                    slot_out[lane].tx.tag   = slot_q[primary].b_ack_tag;
                  end
                  if (entry.rv0) begin
                    entry.rv1 = 1'b1;
                    entry.rslot1 = lane;
                  end else begin
                    entry.rv0 = 1'b1;
                    entry.rslot0 = lane;
                  end
                  slot_out[primary].b_count  = slot_q[primary].b_count + 1'b1;
                  slot_out[primary].b_newest = command.token;
                end
              end
            end
          end
        end

        CMD_EVAL: begin
          if (slot_q[command.slot].busy && slot_q[command.slot].session == command.session) begin
            evaluate(entry, command.slot);
          end
        end

        CMD_ABORT: begin
          abort_done = 1'b1;
          if (x_ok) begin
            abort_slot(x);
          end
          if (r0_ok) begin
            abort_slot(r0);
          end
          if (r1_ok) begin
            abort_slot(r1);
          end
          if (b_ok) begin
            slot_out[primary].b_closed = 1'b1;
            slot_out[primary].b_aborted = 1'b1;
            eval_set[primary] = 1'b1;
          end
          entry.xv  = 1'b0;
          entry.rv0 = 1'b0;
          entry.rv1 = 1'b0;
        end

        CMD_CLOSE: begin
          close_done = 1'b1;
          if (b_ok) begin
            slot_out[primary].b_closed = 1'b1;
            eval_set[primary] = 1'b1;
          end
        end

        default: begin
        end
      endcase
    end
    entry_out = entry;
  end

  // Void a claim that must go
  // A claim picked this cycle already reads CL_OUT here, so it becomes a cancel.
  function automatic claim_e cancel_claim(claim_e state);
    case (state)
      CL_REQ:  return CL_NONE;
      CL_OUT:  return CL_CANCEL;
      default: return state;
    endcase
  endfunction

  // Move a slot to the end state
  function automatic void end_slot(slot_t index, xchg_status_e status, logic give_outcome);
    slot_out[index].xstate   = XS_END;
    slot_out[index].status   = status;
    slot_out[index].rec_pend = 1'b1;
    slot_out[index].tx.state = cancel_claim(slot_out[index].tx.state);
    slot_out[index].rx.state = cancel_claim(slot_out[index].rx.state);
    if (give_outcome && !slot_q[index].local_done) begin
      slot_out[index].out_pend = 1'b1;
      slot_out[index].out_kind = OUT_NEXT;
      slot_out[index].out_fu   = slot_q[index].role == ROLE_RESPONDER && status == XST_COMPLETE;
    end
  endfunction

  function automatic void abort_slot(slot_t index);
    if (slot_q[index].xstate != XS_END && slot_q[index].xstate != XS_FREE) begin
      end_slot(index, XST_ABORTED, 1'b0);
      if (slot_q[index].request) begin
        slot_out[index].b_closed = 1'b1;
      end
    end
  endfunction

  function automatic void drop_reference(inout entry_t entry, input slot_t index);
    if (entry.rv0 && entry.rslot0 == index) begin
      entry.rv0 = entry.rv1;
      entry.rslot0 = entry.rslot1;
      entry.rv1 = 1'b0;
    end else if (entry.rv1 && entry.rslot1 == index) begin
      entry.rv1 = 1'b0;
    end
  endfunction

  function automatic void count_class(token_t token, token_t last);
    case (classify(
        token, last
    ))
      TC_DUPLICATE: bump.duplicate = 1'b1;
      TC_STALE: bump.stale = 1'b1;
      default: bump.newer = 1'b1;
    endcase
  endfunction

  function automatic void open_lane(slot_t index, slot_t primary, token_t token, tag_t tag);
    slot_out[index].xstate = XS_WAIT;
    slot_out[index].request = 1'b0;
    slot_out[index].role = ROLE_INITIATOR;
    slot_out[index].token = token;
    slot_out[index].gen = slot_q[primary].gen;
    slot_out[index].burst_seq = slot_q[primary].burst_seq;
    slot_out[index].retries = '0;
    slot_out[index].txd_seen = 1'b0;
    slot_out[index].rx_seen = 1'b1;
    slot_out[index].report_seen = 1'b0;
    slot_out[index].local_done = 1'b0;
    slot_out[index].tx = '0;
    slot_out[index].rx = '0;
    slot_out[index].rx.state = CL_REQ;
    slot_out[index].rx.tag = tag;
    refresh[index] = 1'b1;
    slot_out[index].expired = 1'b0;
  endfunction


  // Look at one slot after a join answer, a timeout or a lane retiring
  function automatic void evaluate(inout entry_t entry, input slot_t index);
    /* verilator lint_off UNUSEDSIGNAL */  // only state and join fields are read
    mslot_t slot;
    /* verilator lint_on UNUSEDSIGNAL */
    xchg_status_e status;
    slot = slot_q[index];
    if (slot.tx.joined && slot.tx.ok && slot.rx.joined && slot.rx.ok) begin
      status = (data_q[index].tx_epoch != data_q[index].rx_epoch) ? XST_TB_STEP : XST_COMPLETE;
    end else begin
      status = XST_INVALID;
    end
    if (slot.xstate == XS_WAIT && slot.expired) begin
      end_slot(index, XST_TIMEOUT, !slot.request);
      if (slot.request) begin
        slot_out[index].b_closed = 1'b1;
      end
      forget(entry, index);
    end else if (slot.xstate == XS_REPORT && slot.expired) begin
      end_slot(index, XST_NO_REPORT, 1'b0);
      forget(entry, index);
    end else if (slot.xstate == XS_WAIT && slot.tx.joined && slot.rx.joined &&
                 slot.tx.state == CL_NONE && slot.rx.state == CL_NONE) begin
      if (slot.role == ROLE_RESPONDER || status != XST_COMPLETE || slot.report_seen) begin
        end_slot(index, status, 1'b1);
        forget(entry, index);
      end else begin
        slot_out[index].xstate = XS_REPORT;
        slot_out[index].local_done = 1'b1;
        slot_out[index].out_pend = 1'b1;
        slot_out[index].out_kind = OUT_NEXT;
        slot_out[index].out_fu = 1'b0;
        refresh[index] = 1'b1;
        slot_out[index].expired = 1'b0;
      end
    end else if (slot.primary && slot.b_closed && !slot.finish && slot.xstate == XS_FREE &&
                 slot_q[slot.partner].xstate == XS_FREE) begin
      slot_out[index].xstate   = XS_END;
      slot_out[index].finish   = 1'b1;
      slot_out[index].out_pend = !slot.b_aborted;
      slot_out[index].out_kind = OUT_BURST_END;
      slot_out[index].out_fu   = 1'b0;
      if (entry.bv && entry.bslot == index) begin
        entry.bv = 1'b0;
      end
    end
  endfunction

  // Remove an ended slot from the table word
  function automatic void forget(inout entry_t entry, input slot_t index);
    if (entry.xv && entry.xslot == index) begin
      entry.xv = 1'b0;
    end
    drop_reference(entry, index);
    entry.last = slot_q[index].token;
  endfunction

endmodule
