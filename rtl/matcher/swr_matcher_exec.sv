// Matcher stage 2 decision

module swr_matcher_exec
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic valid,
    input logic [1:0] phase,
    input cmd_t command_in,
    input entry_t entry_in,
    input mslot_t [XCHG_SLOTS-1:0] slot_q,
    input mslot_t [XCHG_SLOTS-1:0] slot_in,
    input logic [XCHG_SLOTS-1:0] session_hit,
    input logic [XCHG_SLOTS-1:0] follow_hit,
    input mburst_t burst_in,
    output logic burst_write,
    output mburst_t burst_out,
    output logic write,
    output slot_t target,
    output logic [XCHG_SLOTS-1:0] target_hot,
    output mslot_t slot_out,
    output claim_op_t tx_op,
    output claim_op_t rx_op,

    output logic lane_open,
    output logic refresh,
    output logic eval_set,
    output logic fu_write,
    output entry_t entry_out,
    output bump_t bump,
    output logic stall,
    output logic [1:0] next_phase,
    output logic abort_done,
    output logic close_done
);

  // Steps of a peer frame and of an abort, one slot each
  localparam logic [1:0] STEP_FOLLOW = 2'd0;
  localparam logic [1:0] STEP_DROP = 2'd1;
  localparam logic [1:0] STEP_OPEN = 2'd2;
  localparam logic [1:0] STEP_EXCHANGE = 2'd0;
  localparam logic [1:0] STEP_LANE0 = 2'd1;
  localparam logic [1:0] STEP_LANE1 = 2'd2;

  entry_t entry;
  cmd_t command;
  slot_t x;
  slot_t r0;
  slot_t r1;
  slot_t primary;
  logic x_ok;
  logic r0_ok;
  logic r1_ok;
  logic b_ok;
  slot_t pick;
  logic [XCHG_SLOTS-1:0] pick_hot;
  logic pick_write;
  mslot_t chosen;
  /* verilator lint_off UNUSEDSIGNAL */  // only the decision fields are read
  mslot_t current;
  /* verilator lint_on UNUSEDSIGNAL */
  mslot_t next;
  entry_t word;
  mburst_t burst;
  logic [XCHG_SLOTS-1:0] token_hit;
  logic [XCHG_SLOTS-1:0] txd_fits;
  logic [XCHG_SLOTS-1:0] follow_fits;

  assign entry = entry_in;
  assign command = command_in;
  assign x = entry.xslot;
  assign r0 = entry.rslot0;
  assign r1 = entry.rslot1;
  assign primary = entry.bslot;

  // Compare every slot with the command first, so that the table word only picks a bit
  // The session and follow-up token compares come registered from stage 1
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      token_hit[i] = slot_q[i].token == command.token;
      txd_fits[i] = session_hit[i] && slot_q[i].xstate == XS_WAIT && token_hit[i] &&
          !slot_q[i].txd_seen;
      follow_fits[i] = session_hit[i] &&
          (slot_q[i].xstate == XS_WAIT || slot_q[i].xstate == XS_REPORT) &&
          follow_hit[i] && !slot_q[i].report_seen;
    end
  end

  assign x_ok = entry.xv && session_hit[x];
  assign r0_ok = entry.rv0 && session_hit[r0];
  assign r1_ok = entry.rv1 && session_hit[r1];
  assign b_ok = entry.bv && session_hit[primary] && slot_q[primary].primary;
  assign burst_write = valid;
  assign burst_out = burst;

  // Choose the one slot this step may write
  // The choice is kept one-hot as well, from decoded table fields, so that the late hit
  // and lane decisions only steer the slot multiplexers and not their address decode.
  function automatic logic [XCHG_SLOTS-1:0] hot(slot_t index);
    logic [XCHG_SLOTS-1:0] vector;
    vector = '0;
    vector[index] = 1'b1;
    return vector;
  endfunction

  always_comb begin
    logic hit0;
    logic hit1;
    logic keep_owner;
    slot_t partner;
    pick = x;
    pick_hot = hot(x);
    pick_write = 1'b0;
    hit0 = 1'b0;
    hit1 = 1'b0;
    keep_owner = 1'b0;
    partner = slot_q[primary].partner;
    if (valid) begin
      case (command.kind)
        CMD_OPEN: begin
          pick = command.slot;
          pick_hot = hot(command.slot);
        end
        CMD_TXD: begin
          if (command.event_kind[0] == TXK_FRAME) begin
            pick_write = 1'b1;
          end else begin
            hit0 = entry.rv0 && txd_fits[r0];
            hit1 = entry.rv1 && txd_fits[r1];
            pick = hit0 ? r0 : hit1 ? r1 : primary;
            pick_hot = hit0 ? hot(r0) : hit1 ? hot(r1) : hot(primary);
            pick_write = HAS_INITIATOR;
          end
        end
        CMD_RX: begin
          pick_write = 1'b1;
          if (command.event_kind != RXK_RESPONSE) begin
            pick_write = HAS_INITIATOR;
            if (command.fu_valid && phase == STEP_FOLLOW) begin
              hit0 = entry.rv0 && follow_fits[r0];
              pick = hit0 ? r0 : r1;
              pick_hot = hit0 ? hot(r0) : hot(r1);
            end else if (entry.rv0 && entry.rv1 && phase != STEP_OPEN) begin
              pick = r0;
              pick_hot = hot(r0);
            end else begin
              // Lane a new exchange takes: the one no open exchange uses
              keep_owner = entry.rv0 ? r0 != primary : slot_q[primary].xstate == XS_FREE;
              pick = keep_owner ? primary : partner;
              pick_hot = keep_owner ? hot(primary) : hot(partner);
            end
          end
        end
        CMD_EVAL: begin
          pick = command.slot;
          pick_hot = hot(command.slot);
          pick_write = 1'b1;
        end
        CMD_ABORT: begin
          case (phase)
            STEP_EXCHANGE: begin
              pick = x;
              pick_hot = hot(x);
            end
            STEP_LANE0: begin
              pick = r0;
              pick_hot = hot(r0);
            end
            STEP_LANE1: begin
              pick = r1;
              pick_hot = hot(r1);
            end
            default: begin
              pick = primary;
              pick_hot = hot(primary);
            end
          endcase
          pick_write = 1'b1;
        end
        CMD_CLOSE: begin
          pick = primary;
          pick_hot = hot(primary);
          pick_write = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // Read the chosen slot through its one-hot choice
  always_comb begin
    current = '0;
    chosen = '0;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (pick_hot[i]) begin
        current = current | slot_q[i];
        chosen = chosen | slot_in[i];
      end
    end
  end



  // Decide one command against the registered slots
  always_comb begin
    logic hit0;
    logic hit1;
    logic accept;
    logic lane_ok;

    next = chosen;
    burst = burst_in;
    tx_op = CLAIM_KEEP;
    rx_op = CLAIM_KEEP;
    refresh = 1'b0;
    lane_open = 1'b0;
    fu_write = 1'b0;
    eval_set = 1'b0;
    bump = '0;
    stall = 1'b0;
    next_phase = phase;
    abort_done = 1'b0;
    close_done = 1'b0;
    word = entry;
    hit0 = 1'b0;
    hit1 = 1'b0;
    accept = 1'b0;
    lane_ok = 1'b0;

    if (valid) begin
      case (command.kind)
        CMD_OPEN: begin
          if (word.xv) begin
            bump.protocol = 1'b1;
          end
          word.xv = 1'b1;
          word.xslot = command.slot;
          if (command.burst) begin
            word.bv = 1'b1;
            word.bslot = command.slot;
            word.bidx = command.bidx;
          end
        end

        CMD_TXD: begin
          if (command.event_kind[0] == TXK_FRAME) begin
            if (entry.xv && txd_fits[x]) begin
              refresh = 1'b1;
              next.expired = 1'b0;
              if (command.status == TXS_ACKED) begin
                next.txd_seen = 1'b1;
                if (current.request) begin
                  next.xstate = XS_FREE;
                  next.request = 1'b0;
                  burst.live = 1'b1;
                  word.xv = 1'b0;
                  eval_set = 1'b1;
                end else begin
                  next.tx.state = CL_REQ;
                  next.tx.tag   = command.tag;
                  tx_op = CLAIM_ASK;
                end
              end else if (command.status == TXS_SENT) begin
                bump.protocol = 1'b1;
              end else begin
                next.rx_seen   = 1'b0;
                next.rx.joined = 1'b0;
                next.rx.state  = cancel_claim(next.rx.state);
                rx_op = CLAIM_CANCEL;
                if (current.can_retry) begin
                  next.xstate   = XS_RETRY;
                  next.out_pend = 1'b1;
                end else begin
                  end_slot(XST_FAILED, !current.request);
                  if (current.request) begin
                    burst.closed = 1'b1;
                  end
                  word.xv   = 1'b0;
                  word.last = current.token;
                end
              end
            end else begin
              count_class(command.token, x_ok ? slot_q[x].token : word.last);
            end
          end else if (HAS_INITIATOR) begin
            hit0 = entry.rv0 && txd_fits[r0];
            hit1 = entry.rv1 && txd_fits[r1];
            if (hit0 || hit1) begin
              refresh = 1'b1;
              next.expired = 1'b0;
              if (command.status == TXS_SENT) begin
                next.txd_seen = 1'b1;
                next.tx.state = CL_REQ;
                next.tx.tag   = command.tag;
                tx_op = CLAIM_ASK;
              end else begin
                end_slot(XST_FAILED, 1'b1);
                drop_reference(pick);
                word.last = current.token;
              end
            end else if (b_ok && command.status == TXS_SENT && burst_in.live &&
                         !burst_in.closed &&
                         (burst_in.count == '0 ||
                          classify(
                    command.token, burst_in.newest
                ) == TC_NEWER)) begin
              // Keep an acknowledgment that overtook its frame until the frame opens
              burst.ack_valid = 1'b1;
              burst.ack_token = command.token;
              burst.ack_tag   = command.tag;
            end else begin
              count_class(command.token, word.last);
            end
          end else begin
            bump.protocol = 1'b1;
          end
        end

        CMD_RX: begin
          if (command.event_kind == RXK_RESPONSE) begin
            if (x_ok && current.xstate == XS_WAIT && current.role == ROLE_RESPONDER &&
                token_hit[x] && !current.rx_seen) begin
              next.rx_seen = 1'b1;
              next.rx.state = CL_REQ;
              next.rx.tag = command.tag;
              rx_op = CLAIM_ASK;
              refresh = 1'b1;
              next.expired = 1'b0;
            end else begin
              count_class(command.token, x_ok ? slot_q[x].token : word.last);
            end
          end else if (!HAS_INITIATOR) begin
            bump.no_burst = 1'b1;
          end else if (command.fu_valid && phase == STEP_FOLLOW) begin
            // Follow-up first, once
            hit0 = entry.rv0 && follow_fits[r0];
            hit1 = entry.rv1 && follow_fits[r1];
            if (hit0 || hit1) begin
              next.report_seen = 1'b1;
              fu_write = 1'b1;
              if (current.xstate == XS_REPORT) begin
                end_slot(XST_COMPLETE, 1'b0);
                drop_reference(pick);
                word.last = current.token;
              end
            end else begin
              count_class(command.fu_token, word.last);
            end
            if (command.event_kind == RXK_FRAME) begin
              stall = 1'b1;
              next_phase = STEP_DROP;
            end
          end else if (command.event_kind == RXK_FRAME) begin
            // Then the frame opens an exchange
            accept = b_ok && burst_in.live && !burst_in.closed && burst_in.count < burst_in.limit;
            if (!accept) begin
              bump.no_burst = 1'b1;
            end else if ((burst_in.count != '0 && command.token == burst_in.newest) ||
                         (entry.rv0 && token_hit[r0]) || (entry.rv1 && token_hit[r1])) begin
              bump.duplicate = 1'b1;
            end else if (word.rv0 && word.rv1 && phase != STEP_OPEN) begin
              // End the older open exchange first
              end_slot(XST_NO_REPORT, 1'b1);
              word.last = current.token;
              drop_reference(pick);
              stall = 1'b1;
              next_phase = STEP_OPEN;
            end else begin
              lane_ok = current.xstate == XS_FREE;
              if (!lane_ok) begin
                stall = 1'b1;
                next_phase = STEP_OPEN;
              end else begin
                open_lane(command.token, command.tag);
                tx_op = CLAIM_CLEAR;
                rx_op = CLAIM_ASK;
                if (burst_in.ack_valid && burst_in.ack_token == command.token) begin
                  next.txd_seen = 1'b1;
                  next.tx.state = CL_REQ;
                  next.tx.tag   = burst_in.ack_tag;
                  tx_op = CLAIM_ASK;
                end
                if (word.rv0) begin
                  word.rv1 = 1'b1;
                  word.rslot1 = pick;
                end else begin
                  word.rv0 = 1'b1;
                  word.rslot0 = pick;
                end
                burst.ack_valid = 1'b0;
                burst.count = burst_in.count + 1'b1;
                burst.newest = command.token;
              end
            end
          end
        end

        CMD_EVAL: begin
          if (current.busy && current.session == command.session) begin
            evaluate();
          end
        end

        CMD_ABORT: begin
          stall = 1'b1;
          next_phase = phase + 1'b1;
          case (phase)
            STEP_EXCHANGE: begin
              if (x_ok) begin
                abort_slot();
              end
              word.xv = 1'b0;
            end
            STEP_LANE0: begin
              if (r0_ok) begin
                abort_slot();
              end
              word.rv0 = 1'b0;
            end
            STEP_LANE1: begin
              if (r1_ok) begin
                abort_slot();
              end
              word.rv1 = 1'b0;
            end
            default: begin
              stall = 1'b0;
              abort_done = 1'b1;
              if (b_ok) begin
                burst.closed = 1'b1;
                burst.aborted = 1'b1;
                eval_set = 1'b1;
              end
              word.xv  = 1'b0;
              word.rv0 = 1'b0;
              word.rv1 = 1'b0;
            end
          endcase
        end

        CMD_CLOSE: begin
          close_done = 1'b1;
          if (b_ok) begin
            burst.closed = 1'b1;
            eval_set = 1'b1;
          end
        end

        default: begin
        end
      endcase
    end
    entry_out = word;
  end

  assign write = pick_write;
  assign target = pick;
  assign target_hot = pick_hot;
  assign slot_out = next;

  // Move the target slot to the end state
  function automatic void end_slot(xchg_status_e status, logic give_outcome);
    next.xstate   = XS_END;
    next.status   = status;
    next.rec_pend = 1'b1;
    next.tx.state = cancel_claim(next.tx.state);
    next.rx.state = cancel_claim(next.rx.state);
    tx_op = CLAIM_CANCEL;
    rx_op = CLAIM_CANCEL;
    if (give_outcome && !current.local_done) begin
      next.out_pend = 1'b1;
    end
  endfunction

  function automatic void abort_slot();
    if (current.xstate != XS_END && current.xstate != XS_FREE) begin
      end_slot(XST_ABORTED, 1'b0);
      if (current.request) begin
        burst.closed = 1'b1;
      end
    end
  endfunction

  function automatic void drop_reference(slot_t index);
    if (word.rv0 && word.rslot0 == index) begin
      word.rv0 = word.rv1;
      word.rslot0 = word.rslot1;
      word.rv1 = 1'b0;
    end else if (word.rv1 && word.rslot1 == index) begin
      word.rv1 = 1'b0;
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

  function automatic void open_lane(token_t token, tag_t tag);
    lane_open = 1'b1;
    next.xstate = XS_WAIT;
    next.request = 1'b0;
    next.role = ROLE_INITIATOR;
    next.token = token;
    next.gen = slot_q[primary].gen;
    next.retries = '0;
    next.txd_seen = 1'b0;
    next.rx_seen = 1'b1;
    next.report_seen = 1'b0;
    next.local_done = 1'b0;
    next.tx = '0;
    next.rx = '0;
    next.rx.state = CL_REQ;
    next.rx.tag = tag;
    refresh = 1'b1;
    next.expired = 1'b0;
  endfunction

  // Look at one slot after a join answer, a timeout or a lane retiring
  function automatic void evaluate();
    xchg_status_e status;
    if (current.tx.joined && current.tx.ok && current.rx.joined && current.rx.ok) begin
      status = current.step ? XST_TB_STEP : XST_COMPLETE;
    end else begin
      status = XST_INVALID;
    end
    if (current.xstate == XS_WAIT && current.expired) begin
      end_slot(XST_TIMEOUT, !current.request);
      if (current.request) begin
        burst.closed = 1'b1;
      end
      forget();
    end else if (current.xstate == XS_REPORT && current.expired) begin
      end_slot(XST_NO_REPORT, 1'b0);
      forget();
    end else if (current.xstate == XS_WAIT && current.tx.joined && current.rx.joined &&
                 current.tx.state == CL_NONE && current.rx.state == CL_NONE) begin
      if (current.role == ROLE_RESPONDER || status != XST_COMPLETE || current.report_seen) begin
        end_slot(status, 1'b1);
        forget();
      end else begin
        next.xstate = XS_REPORT;
        next.local_done = 1'b1;
        next.out_pend = 1'b1;
        refresh = 1'b1;
        next.expired = 1'b0;
      end
    end else if (current.primary && burst_in.closed && !current.finish &&
                 current.xstate == XS_FREE && slot_q[current.partner].xstate == XS_FREE) begin
      next.xstate   = XS_END;
      next.finish   = 1'b1;
      next.out_pend = !burst_in.aborted;
      if (word.bv && word.bslot == command.slot) begin
        word.bv = 1'b0;
      end
    end
  endfunction

  // Remove an ended slot from the table word
  function automatic void forget();
    if (word.xv && word.xslot == command.slot) begin
      word.xv = 1'b0;
    end
    drop_reference(command.slot);
    word.last = current.token;
  endfunction

endmodule
