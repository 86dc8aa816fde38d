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
    /* verilator lint_off UNUSEDSIGNAL */  // burst_seq and the averaging slot go to the data words
    input open_cmd_t open_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input alloc_t alloc,
    input mslot_t [XCHG_SLOTS-1:0] slot_q,
    input mburst_t burst_in,
    input logic sweep_expired,
    output logic burst_write,
    output burst_t burst_index,
    output mburst_t burst_out,
    output logic burst_claim,
    output logic burst_row0_write,
    output logic burst_row1_write,
    output logic [XCHG_SLOTS-1:0] busy_set,
    output logic open_done,
    output logic open_drop,
    output logic write,
    output slot_t target,
    output logic [XCHG_SLOTS-1:0] target_hot,
    output slot_write_t slot_write,
    output mslot_t slot_out,
    output claim_op_t tx_op,
    output claim_op_t rx_op,

    output logic refresh,
    output logic eval_set,
    output logic fu_write,
    output entry_t entry_out,
    output bump_t bump,
    output logic stall,
    output logic park,
    output logic [XCHG_SLOTS-1:0] park_lanes,
    output logic [1:0] next_phase,
    output logic abort_done,
    output logic close_done
);

  entry_t entry;
  cmd_t command;
  logic x_ok;
  logic r0_ok;
  logic r1_ok;
  logic b_ok;
  slot_t pick;
  logic [XCHG_SLOTS-1:0] pick_hot;
  logic pick_write;
  /* verilator lint_off UNUSEDSIGNAL */  // each read keeps only the fields its step needs
  mslot_t view;
  mslot_t owner;
  mslot_t lane0;
  mslot_t lane1;
  mslot_t late;
  /* verilator lint_on UNUSEDSIGNAL */
  mslot_t next;
  slot_write_t put;
  entry_t word;
  mburst_t burst;
  logic x_fits;
  logic x_token_hit;
  logic view_partner_free;
  logic txd_hit0;
  logic txd_hit1;
  logic follow_hit0;
  logic follow_hit1;
  logic lane_free;
  logic drop_older;
  logic lane0_token_hit;
  logic lane1_token_hit;
  logic late_report;
  logic drop_first;
  logic drop_second;
  logic clear_first;
  logic add_lane;
  logic [EARLY_ACKS-1:0] ack_hit;

  assign entry   = entry_in;
  assign command = command_in;

  // Read the slots the command names and choose the one this step writes
  swr_matcher_view #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_view (
      .valid            (valid),
      .phase            (phase),
      .command          (command),
      .entry            (entry),
      .open_retry       (open_in.retry),
      .alloc            (alloc),
      .slot_q           (slot_q),
      .burst_in         (burst_in),
      .x_ok             (x_ok),
      .r0_ok            (r0_ok),
      .r1_ok            (r1_ok),
      .b_ok             (b_ok),
      .view             (view),
      .owner            (owner),
      .lane0            (lane0),
      .lane1            (lane1),
      .late             (late),
      .x_fits           (x_fits),
      .x_token_hit      (x_token_hit),
      .view_partner_free(view_partner_free),
      .txd_hit0         (txd_hit0),
      .txd_hit1         (txd_hit1),
      .follow_hit0      (follow_hit0),
      .follow_hit1      (follow_hit1),
      .late_report      (late_report),
      .lane0_token_hit  (lane0_token_hit),
      .lane1_token_hit  (lane1_token_hit),
      .lane_free        (lane_free),
      .drop_older       (drop_older),
      .lanes_hot        (park_lanes),
      .ack_hit          (ack_hit),
      .pick             (pick),
      .pick_hot         (pick_hot),
      .pick_write       (pick_write)
  );

  assign burst_out = burst;

  // Decide one command against the registered slots
  // Only the fields a step changes are written, each with its own enable, so the slot
  // keeps every other field without a read of the chosen slot on the write path.
  always_comb begin
    logic accept;

    next = '0;
    put = '0;
    burst = burst_in;
    tx_op = CLAIM_KEEP;
    rx_op = CLAIM_KEEP;
    refresh = 1'b0;
    fu_write = 1'b0;
    eval_set = 1'b0;
    bump = '0;
    stall = 1'b0;
    park = 1'b0;
    next_phase = phase;
    abort_done = 1'b0;
    close_done = 1'b0;
    word = entry;
    drop_first = 1'b0;
    drop_second = 1'b0;
    clear_first = 1'b0;
    add_lane = 1'b0;
    accept = 1'b0;
    burst_write = valid;
    burst_index = pass_burst(command.kind, command.burst, entry.bidx);
    burst_claim = 1'b0;
    burst_row0_write = 1'b0;
    burst_row1_write = 1'b0;
    busy_set = '0;
    open_done = 1'b0;
    open_drop = 1'b0;

    if (valid) begin
      case (command.kind)
        CMD_OPEN: begin
          open_done = 1'b1;
          if (open_in.retry) begin
            retarget();
          end else if (open_in.role == ROLE_RESPONDER) begin
            if (!alloc.one_free) begin
              drop_open();
            end else begin
              allocate(1'b0);
              busy_set = hot(alloc.first);
              name_exchange(1'b0);
            end
          end else if (!HAS_INITIATOR || !alloc.two_free || !alloc.burst_free) begin
            drop_open();
          end else if (phase == STEP_PRIMARY) begin
            // The primary first, then its partner in the next step
            allocate(1'b1);
            open_burst();
            open_done = 1'b0;
            stall = 1'b1;
            next_phase = STEP_SECONDARY;
          end else begin
            allocate_secondary();
            busy_set = hot(alloc.first) | hot(alloc.second);
            name_exchange(1'b1);
          end
        end

        CMD_TXD: begin
          if (command.event_kind[0] == TXK_FRAME) begin
            if (x_fits) begin
              restart();
              if (command.status == TXS_ACKED) begin
                next.txd_seen = 1'b1;
                put.txd_seen  = 1'b1;
                if (view.request) begin
                  next.xstate = XS_FREE;
                  put.xstate = 1'b1;
                  next.request = 1'b0;
                  put.request = 1'b1;
                  burst.live = 1'b1;
                  word.xv = 1'b0;
                  eval_set = 1'b1;
                end else begin
                  next.tx.tag = command.tag;
                  put.tx_tag = 1'b1;
                  tx_op = CLAIM_ASK;
                end
              end else if (command.status == TXS_SENT) begin
                bump.protocol = 1'b1;
              end else begin
                next.rx_seen = 1'b0;
                put.rx_seen = 1'b1;
                next.rx.joined = 1'b0;
                put.rx_joined = 1'b1;
                rx_op = CLAIM_CANCEL;
                if (view.can_retry) begin
                  next.xstate = XS_RETRY;
                  put.xstate = 1'b1;
                  next.out_pend = 1'b1;
                  put.out_pend = 1'b1;
                end else begin
                  end_slot(XST_FAILED, !view.request, view.local_done);
                  if (view.request) begin
                    burst.closed = 1'b1;
                  end
                  word.xv   = 1'b0;
                  word.last = view.token;
                end
              end
            end else begin
              count_class(command.token, x_ok ? view.token : word.last);
            end
          end else if (HAS_INITIATOR) begin
            if (txd_hit0 || txd_hit1) begin
              restart();
              if (command.status == TXS_SENT) begin
                next.txd_seen = 1'b1;
                put.txd_seen = 1'b1;
                next.tx.tag = command.tag;
                put.tx_tag = 1'b1;
                tx_op = CLAIM_ASK;
              end else begin
                end_slot(XST_FAILED, 1'b1, late.local_done);
                drop_lane(txd_hit0);
                word.last = late.token;
              end
            end else if (b_ok && command.status == TXS_SENT && burst_in.live &&
                         !burst_in.closed &&
                         (burst_in.count == '0 ||
                          classify(
                    command.token, burst_in.newest
                ) == TC_NEWER)) begin
              // Keep an acknowledgment that overtook its frame until the frame opens
              // Entry 0 holds the newest, and the older entry of two is pushed out.
              // An empty entry moves as zeros, because its row was never written
              burst.ack_valid = {burst_in.ack_valid[0], 1'b1};
              burst.ack_token = {burst_in.ack_valid[0] ? burst_in.ack_token[0] : '0, command.token};
              burst.ack_tag = {burst_in.ack_valid[0] ? burst_in.ack_tag[0] : '0, command.tag};
              burst_row1_write = 1'b1;
            end else begin
              count_class(command.token, word.last);
            end
          end else begin
            bump.protocol = 1'b1;
          end
        end

        CMD_RX: begin
          if (command.event_kind == RXK_RESPONSE) begin
            if (x_ok && view.xstate == XS_WAIT && view.role == ROLE_RESPONDER &&
                x_token_hit && !view.rx_seen) begin
              next.rx_seen = 1'b1;
              put.rx_seen = 1'b1;
              next.rx.tag = command.tag;
              put.rx_tag = 1'b1;
              rx_op = CLAIM_ASK;
              restart();
            end else begin
              count_class(command.token, x_ok ? view.token : word.last);
            end
          end else if (!HAS_INITIATOR) begin
            bump.no_burst = 1'b1;
          end else if (command.fu_valid && phase == STEP_FOLLOW) begin
            // Follow-up first, once
            if (follow_hit0 || follow_hit1) begin
              next.report_seen = 1'b1;
              put.report_seen = 1'b1;
              fu_write = 1'b1;
              if (late_report) begin
                end_slot(XST_COMPLETE, 1'b0, late.local_done);
                drop_lane(follow_hit0);
                word.last = late.token;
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
                         (entry.rv0 && lane0_token_hit) || (entry.rv1 && lane1_token_hit)) begin
              bump.duplicate = 1'b1;
            end else if (drop_older && phase != STEP_OPEN) begin
              // End the older open exchange first
              end_slot(XST_NO_REPORT, 1'b1, lane0.local_done);
              word.last = lane0.token;
              drop_lane(1'b1);
              stall = 1'b1;
              next_phase = STEP_OPEN;
            end else if (!lane_free) begin
              // Wait in the frame register, outside the pipeline, for a lane to retire
              park = 1'b1;
            end else begin
              open_lane(command.token, command.tag);
              tx_op = CLAIM_CLEAR;
              rx_op = CLAIM_ASK;
              if (|ack_hit) begin
                next.txd_seen = 1'b1;
                next.tx.tag = ack_hit[0] ? burst_in.ack_tag[0] : burst_in.ack_tag[1];
                tx_op = CLAIM_ASK;
              end

              // Keep only the acknowledgments of frames still to come
              for (int e = 0; e < EARLY_ACKS; e++) begin
                burst.ack_valid[e] = burst_in.ack_valid[e] &&
                    classify(burst_in.ack_token[e], command.token) == TC_NEWER;
              end
              add_lane = 1'b1;
              burst.count = burst_in.count + 1'b1;
              burst.newest = command.token;
              burst_row0_write = 1'b1;
            end
          end
        end

        CMD_EVAL: begin
          if (view.busy && view.session == command.session) begin
            evaluate();
          end
        end

        CMD_SWEEP: begin
          if (view.busy && view.session == command.session && sweep_expired) begin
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
              clear_first = 1'b1;
            end
            STEP_LANE1: begin
              if (r1_ok) begin
                abort_slot();
              end
              drop_second = 1'b1;
            end
            default: begin
              stall = 1'b0;
              abort_done = 1'b1;
              if (b_ok) begin
                burst.closed = 1'b1;
                burst.aborted = 1'b1;
                eval_set = 1'b1;
              end
              word.xv = 1'b0;
              clear_first = 1'b1;
              drop_second = 1'b1;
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

    // Apply the step's lane changes to the two lane references
    // The decision only raises flags, and the references are chosen from them by one flat
    // multiplexer, so the late lane hits do not pass through the decision's priority chain.
    entry_out = word;
    entry_out.rv0 = drop_first ? entry.rv1 : (entry.rv0 || add_lane) && !clear_first;
    entry_out.rslot0 = drop_first ? entry.rslot1 : (add_lane && !entry.rv0) ? pick : entry.rslot0;
    entry_out.rv1 = !drop_first && !drop_second && (entry.rv1 || (add_lane && entry.rv0));
    entry_out.rslot1 = (add_lane && entry.rv0) ? pick : entry.rslot1;
  end

  assign write = pick_write;
  assign target = pick;
  assign target_hot = pick_hot;
  assign slot_write = put;
  assign slot_out = next;

  // Count an open that finds nothing to take
  function automatic void drop_open();
    bump.protocol = 1'b1;
    open_drop = 1'b1;
  endfunction

  // Re-target the session's slot that waits for this retry
  function automatic void retarget();
    if (x_ok && view.xstate == XS_RETRY) begin
      next.xstate = XS_WAIT;
      put.xstate = 1'b1;
      next.token = open_in.token;
      put.token = 1'b1;
      next.can_retry = open_in.can_retry;
      put.can_retry = 1'b1;
      next.retries = view.retries + 1'b1;
      put.retries = 1'b1;
      next.txd_seen = 1'b0;
      put.txd_seen = 1'b1;
      next.rx_seen = 1'b0;
      put.rx_seen = 1'b1;
      next.tx.joined = 1'b0;
      put.tx_joined = 1'b1;
      next.rx.joined = 1'b0;
      put.rx_joined = 1'b1;
      restart();
      if (view.request) begin
        burst.token = open_in.token;
        burst_row0_write = 1'b1;
      end
    end else begin
      drop_open();
    end
  endfunction

  // Write a new exchange, or a burst's primary, into the allocated slot
  function automatic void allocate(logic primary_slot);
    next.xstate = XS_WAIT;
    put.xstate = 1'b1;
    next.request = primary_slot;
    put.request = 1'b1;
    next.primary = primary_slot;
    put.primary = 1'b1;
    next.member = primary_slot;
    put.member = 1'b1;
    next.partner = alloc.second;
    put.partner = 1'b1;
    next.burst = alloc.burst;
    put.burst = 1'b1;
    next.session = open_in.session;
    put.session = 1'b1;
    next.gen = open_in.gen;
    put.gen = 1'b1;
    next.role = open_in.role;
    put.role = 1'b1;
    next.token = open_in.token;
    put.token = 1'b1;
    next.can_retry = open_in.can_retry;
    put.can_retry = 1'b1;
    next.retries = '0;
    put.retries = 1'b1;
    next.txd_seen = 1'b0;
    put.txd_seen = 1'b1;
    next.rx_seen = 1'b0;
    put.rx_seen = 1'b1;
    next.report_seen = 1'b0;
    put.report_seen = 1'b1;
    next.local_done = 1'b0;
    put.local_done = 1'b1;
    next.finish = 1'b0;
    put.finish = 1'b1;
    next.tx.joined = 1'b0;
    put.tx_joined = 1'b1;
    next.rx.joined = 1'b0;
    put.rx_joined = 1'b1;
    restart();
  endfunction

  // Write the burst's second lane, free until a peer frame takes it
  function automatic void allocate_secondary();
    next.xstate = XS_FREE;
    put.xstate = 1'b1;
    next.request = 1'b0;
    put.request = 1'b1;
    next.primary = 1'b0;
    put.primary = 1'b1;
    next.member = 1'b1;
    put.member = 1'b1;
    next.partner = alloc.first;
    put.partner = 1'b1;
    next.burst = alloc.burst;
    put.burst = 1'b1;
    next.session = open_in.session;
    put.session = 1'b1;
    next.gen = open_in.gen;
    put.gen = 1'b1;
    next.role = ROLE_INITIATOR;
    put.role = 1'b1;
    next.report_seen = 1'b0;
    put.report_seen = 1'b1;
    next.local_done = 1'b0;
    put.local_done = 1'b1;
    next.finish = 1'b0;
    put.finish = 1'b1;
  endfunction

  // Fill a free burst entry for the open
  function automatic void open_burst();
    burst_index = alloc.burst;
    burst_claim = 1'b1;
    burst = '0;
    burst.used = 1'b1;
    burst.limit = open_in.exchanges;
    burst.token = open_in.token;
    burst_row0_write = 1'b1;
  endfunction

  // Name the new exchange, and a burst's primary, in the session's word
  function automatic void name_exchange(logic burst_open);
    if (word.xv) begin
      bump.protocol = 1'b1;
    end
    word.xv = 1'b1;
    word.xslot = alloc.first;
    if (burst_open) begin
      word.bv = 1'b1;
      word.bslot = alloc.first;
      word.bidx = alloc.burst;
    end
  endfunction

  // Restart the timeout of the target slot
  function automatic void restart();
    refresh = 1'b1;
  endfunction

  // Move the target slot to the end state
  function automatic void end_slot(xchg_status_e status, logic give_outcome, logic local_done);
    next.xstate = XS_END;
    put.xstate = 1'b1;
    next.status = status;
    put.status = 1'b1;
    next.rec_pend = 1'b1;
    put.rec_pend = 1'b1;
    tx_op = CLAIM_CANCEL;
    rx_op = CLAIM_CANCEL;
    if (give_outcome && !local_done) begin
      next.out_pend = 1'b1;
      put.out_pend  = 1'b1;
    end
  endfunction

  function automatic void abort_slot();
    if (view.xstate != XS_END && view.xstate != XS_FREE) begin
      end_slot(XST_ABORTED, 1'b0, view.local_done);
      if (view.request) begin
        burst.closed = 1'b1;
      end
    end
  endfunction

  // Drop the lane a hit chose, without comparing the chosen slot with the word
  function automatic void drop_lane(logic first);
    if (first) begin
      drop_first = 1'b1;
    end else begin
      drop_second = 1'b1;
    end
  endfunction

  function automatic void drop_reference(slot_t index);
    if (entry.rv0 && entry.rslot0 == index) begin
      drop_first = 1'b1;
    end else if (entry.rv1 && entry.rslot1 == index) begin
      drop_second = 1'b1;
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

  // Start a new exchange in the chosen lane
  function automatic void open_lane(token_t token, tag_t tag);
    next.xstate = XS_WAIT;
    put.xstate = 1'b1;
    next.request = 1'b0;
    put.request = 1'b1;
    next.role = ROLE_INITIATOR;
    put.role = 1'b1;
    next.token = token;
    put.token = 1'b1;
    next.gen = owner.gen;
    put.gen = 1'b1;
    next.retries = '0;
    put.retries = 1'b1;
    next.txd_seen = 1'b0;
    put.txd_seen = 1'b1;
    next.rx_seen = 1'b1;
    put.rx_seen = 1'b1;
    next.report_seen = 1'b0;
    put.report_seen = 1'b1;
    next.local_done = 1'b0;
    put.local_done = 1'b1;
    next.tx.tag = '0;
    put.tx_tag = 1'b1;
    next.tx.joined = 1'b0;
    put.tx_joined = 1'b1;
    next.tx.ok = 1'b0;
    put.tx_ok = 1'b1;
    next.rx.tag = tag;
    put.rx_tag = 1'b1;
    next.rx.joined = 1'b0;
    put.rx_joined = 1'b1;
    next.rx.ok = 1'b0;
    put.rx_ok = 1'b1;
    restart();
  endfunction

  // Look at one slot after a join answer, a timeout or a lane retiring
  // A sweep check that found the slot's wait too old ends it
  function automatic void evaluate();
    xchg_status_e status;
    logic expired;
    expired = command.kind == CMD_SWEEP && sweep_expired;
    if (view.tx.joined && view.tx.ok && view.rx.joined && view.rx.ok) begin
      status = view.step ? XST_TB_STEP : XST_COMPLETE;
    end else begin
      status = XST_INVALID;
    end
    if (view.xstate == XS_WAIT && expired) begin
      end_slot(XST_TIMEOUT, !view.request, view.local_done);
      if (view.request) begin
        burst.closed = 1'b1;
      end
      forget();
    end else if (view.xstate == XS_REPORT && expired) begin
      end_slot(XST_NO_REPORT, 1'b0, view.local_done);
      forget();
    end else if (view.xstate == XS_WAIT && view.tx.joined && view.rx.joined &&
                 view.tx.state == CL_NONE && view.rx.state == CL_NONE) begin
      if (view.role == ROLE_RESPONDER || status != XST_COMPLETE || view.report_seen) begin
        end_slot(status, 1'b1, view.local_done);
        forget();
      end else begin
        next.xstate = XS_REPORT;
        put.xstate = 1'b1;
        next.local_done = 1'b1;
        put.local_done = 1'b1;
        next.out_pend = 1'b1;
        put.out_pend = 1'b1;
        restart();
      end
    end else if (view.primary && burst_in.closed && !view.finish && view.xstate == XS_FREE &&
                 view_partner_free) begin
      next.xstate = XS_END;
      put.xstate = 1'b1;
      next.finish = 1'b1;
      put.finish = 1'b1;
      // The outcome names the burst request, whose token the primary keeps from here on
      next.token = burst_in.token;
      put.token = 1'b1;
      next.out_pend = !burst_in.aborted;
      put.out_pend = 1'b1;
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
    word.last = view.token;
  endfunction

endmodule
