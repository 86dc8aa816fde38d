// Matcher stage 2 decision

module swr_matcher_exec
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter bit HAS_INITIATOR = 1
) (
    input logic act,
    input cmd_t command,
    input entry_t entry,
    input srow_t row_a,
    input slot_t slot_a,
    input srow_t row_b,
    input slot_t slot_b,
    input burst_row0_t row0,
    input burst_row1_t row1,
    /* verilator lint_off UNUSEDSIGNAL */  // delivery flags belong to the ports
    input sflags_t flags,
    /* verilator lint_on UNUSEDSIGNAL */
    input burst_flags_t [BURSTS-1:0] burst_flags,
    input logic [BURSTS-1:0] burst_used,
    /* verilator lint_off UNUSEDSIGNAL */  // burst_seq and the averaging slot go to the data words
    input open_cmd_t open_in,
    /* verilator lint_on UNUSEDSIGNAL */
    input alloc_t alloc,
    input logic [STAMP_W-1:0] xchg_tick,
    input logic [STAMP_W-1:0] report_tick,
    input logic sweep_expired,
    input logic frame_held,
    input logic [XCHG_SLOTS-1:0] frame_hold,

    // The slot that the pass writes
    output logic write,
    output slot_t target,
    output srow_t row_out,
    output sflag_t flag_out,
    output sflag_put_t flag_put,
    output claim_op_t tx_op,
    output claim_op_t rx_op,
    output logic tx_tag_put,
    output tag_t tx_tag,
    output logic rx_tag_put,
    output tag_t rx_tag,
    output logic clear_tx,
    output logic clear_rx,
    output logic rec_set,
    output logic out_set,
    output logic [XCHG_SLOTS-1:0] busy_set,
    output logic eval_set,
    output slot_t eval_slot,

    // Session row and burst entry
    output logic entry_write,
    output entry_t entry_out,
    output logic burst_write,
    output logic burst_claim,
    output burst_t burst_index,
    output mburst_t burst_out,
    output logic row0_write,
    output logic row1_write,

    // Counts, the next pass of the command, and the frame register
    output bump_t bump,
    output bump_t frame_bump,
    output logic chain,
    output cmd_t chain_cmd,
    output logic park,
    output logic [XCHG_SLOTS-1:0] park_lanes,
    output logic fu_write,
    output logic stamped,
    output logic open_done,
    output logic open_drop,
    output logic abort_done,
    output logic close_done
);

  burst_t read_index;
  mburst_t burst_in;
  open_take_t take;
  mburst_t open_burst;
  mburst_t burst;
  entry_t word;
  srow_t row;
  logic drop_first;
  logic drop_second;
  logic clear_first;
  logic add_lane;
  logic b_ok;
  logic is_check;
  logic [COUNT_W-1:0] unused;
  logic [XCHG_SLOTS-1:0] present;

  assign present = flags.present;
  assign is_check = command.pass == PASS_CHECK || command.pass == PASS_SWEEP;

  // Assemble the burst entry the pass names from its flags and the rows read
  // A slot check takes its slot's own entry, because after an abort the scheduler may open the
  // session again, and the session's word then names the new burst while the old one drains.
  assign read_index = is_check ? row_a.burst : entry.bidx;

  always_comb begin
    burst_in = '0;
    burst_in.used = burst_used[read_index];
    burst_in.live = burst_flags[read_index].live;
    burst_in.closed = burst_flags[read_index].closed;
    burst_in.aborted = burst_flags[read_index].aborted;
    burst_in.ack_valid = burst_flags[read_index].ack_valid;
    burst_in.second = row0.second;
    burst_in.count = row0.count;
    burst_in.limit = row0.limit;
    burst_in.token = row0.token;
    burst_in.newest = row0.newest;
    burst_in.ack_token = row1.ack_token;
    burst_in.ack_tag = row1.ack_tag;
  end

  assign b_ok = HAS_INITIATOR && entry.bv && flags.primary[entry.bslot];

  // Count the burst's reserved records that it never writes
  // Each opened exchange writes one record, a request that never went live writes one, and
  // the averaging unit writes a summary once the burst has had an exchange or an abort.
  always_comb begin
    unused = burst_in.limit - burst_in.count;
    if (burst_in.count == '0 && burst_in.live && !burst_in.aborted) begin
      unused = unused + 1'b1;
    end
    if (burst_in.aborted && !burst_in.live) begin
      unused = unused - 1'b1;
    end
  end

  // Apply opens and re-sends
  swr_matcher_open #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_open (
      .pass     (command.pass),
      .entry    (entry),
      .row_a    (row_a),
      .slot_a   (slot_a),
      .request  (flags.request[slot_a]),
      .burst_in (burst_in),
      .open_in  (open_in),
      .alloc    (alloc),
      .xchg_tick(xchg_tick),
      .take     (take),
      .burst    (open_burst)
  );

  // Decide one pass
  always_comb begin
    write = 1'b0;
    target = slot_a;
    row = row_a;
    flag_out = '0;
    flag_put = '0;
    tx_op = CLAIM_KEEP;
    rx_op = CLAIM_KEEP;
    tx_tag_put = 1'b0;
    tx_tag = command.tag;
    rx_tag_put = 1'b0;
    rx_tag = command.tag;
    clear_tx = 1'b0;
    clear_rx = 1'b0;
    rec_set = 1'b0;
    out_set = 1'b0;
    busy_set = '0;
    eval_set = 1'b0;
    eval_slot = slot_a;
    word = entry;
    burst = burst_in;
    burst_index = read_index;
    burst_write = 1'b0;
    burst_claim = 1'b0;
    row0_write = 1'b0;
    row1_write = 1'b0;
    bump = '0;
    frame_bump = '0;
    chain = 1'b0;
    chain_cmd = command;
    chain_cmd.fu_valid = 1'b0;
    park = 1'b0;
    fu_write = 1'b0;
    stamped = 1'b0;
    open_done = 1'b0;
    open_drop = 1'b0;
    abort_done = 1'b0;
    close_done = 1'b0;
    drop_first = 1'b0;
    drop_second = 1'b0;
    clear_first = 1'b0;
    add_lane = 1'b0;

    if (act) begin
      case (command.pass)
        PASS_OPEN, PASS_SECOND, PASS_RESEND: begin
          write = take.write;
          target = take.target;
          row = take.row;
          flag_out = take.flag;
          flag_put = take.put;
          clear_tx = take.clear;
          clear_rx = take.clear;
          busy_set = take.busy_set;
          word = take.word;
          burst = open_burst;
          burst_index = take.burst_index;
          burst_write = take.burst_write;
          burst_claim = take.burst_claim;
          row0_write = take.row0_write;
          bump.protocol = take.protocol;
          stamped = take.write && command.pass != PASS_SECOND;
          open_done = take.done;
          open_drop = take.drop;
          chain = take.chain;
          chain_cmd.pass = PASS_SECOND;
        end

        PASS_EVENT: begin
          if (!command.rx) begin
            transmitted();
          end else if (entry.xv && row_a.xstate == XS_WAIT &&
                       flags.role[slot_a] == ROLE_RESPONDER && row_a.token == command.token &&
                       !flags.rx_seen[slot_a]) begin
            touch(slot_a, row_a);
            put_rx_seen(1'b1);
            rx_tag_put = 1'b1;
            rx_op = CLAIM_ASK;
            restart(1'b0);
          end else begin
            count_class(command.token, entry.xv ? row_a.token : entry.last);
          end
        end

        PASS_REPORT: begin
          if (!HAS_INITIATOR) begin
            if (command.rx) begin
              bump.no_burst = 1'b1;
            end else begin
              bump.protocol = 1'b1;
            end
          end else if (!command.rx) begin
            acknowledged();
          end else begin
            reported();
          end
        end

        PASS_DROP: begin
          // End the older open exchange, whose follow-up has not arrived
          if (entry.rv0 && entry.rv1 && !flags.report_seen[slot_a]) begin
            touch(slot_a, row_a);
            end_slot(XST_NO_REPORT, 1'b1, flags.local_done[slot_a]);
            word.last  = row_a.token;
            drop_first = 1'b1;
          end
          // Both lanes still hold an exchange, so the frame waits for the first to retire
          chain_cmd.pass = PASS_LANE;
          park = 1'b1;
        end

        PASS_LANE: begin
          take_lane();
        end

        PASS_ABORT: begin
          chain = command.step != 2'd3;
          chain_cmd.step = command.step + 1'b1;
          case (command.step)
            2'd0: begin
              if (entry.xv) begin
                abort_slot();
              end
              word.xv = 1'b0;
            end
            2'd1: begin
              if (entry.rv0) begin
                abort_slot();
              end
              clear_first = 1'b1;
            end
            2'd2: begin
              if (entry.rv1) begin
                abort_slot();
              end
              drop_second = 1'b1;
            end
            default: begin
              abort_done = 1'b1;
              bump.no_burst = frame_held;
              if (b_ok) begin
                burst.closed = 1'b1;
                burst.aborted = 1'b1;
                burst_write = 1'b1;
                eval_set = 1'b1;
                eval_slot = entry.bslot;
              end
              word.xv = 1'b0;
              clear_first = 1'b1;
              drop_second = 1'b1;
            end
          endcase
        end

        PASS_CLOSE: begin
          close_done = 1'b1;
          if (b_ok) begin
            burst.closed = 1'b1;
            burst_write = 1'b1;
            eval_set = 1'b1;
            eval_slot = entry.bslot;
          end
        end

        PASS_CHECK, PASS_SWEEP: begin
          if (flags.busy[slot_a] && (command.pass == PASS_CHECK || sweep_expired)) begin
            evaluate();
          end
        end

        default: begin
        end
      endcase
    end

    // Apply the pass's lane changes to the two lane references
    entry_out = word;
    entry_out.rv0 = drop_first ? entry.rv1 : (entry.rv0 || add_lane) && !clear_first;
    entry_out.rslot0 = drop_first ? entry.rslot1 : (add_lane && !entry.rv0) ? slot_a : entry.rslot0;
    entry_out.rv1 = !drop_first && !drop_second && (entry.rv1 || (add_lane && entry.rv0));
    entry_out.rslot1 = (add_lane && entry.rv0) ? slot_a : entry.rslot1;
    entry_write = act && !rowless(command.pass) && (!is_check || flags.busy[slot_a]);
    row_out = row;
    burst_out = burst;
    park_lanes = hot(entry.bslot) | hot(chain_cmd.slot);
  end

  // Choose the slot the pass writes, starting from the row it read
  function automatic void touch(slot_t index, srow_t value);
    write = 1'b1;
    target = index;
    row = value;
  endfunction

  function automatic void put_txd_seen(logic value);
    flag_put.txd_seen = 1'b1;
    flag_out.txd_seen = value;
  endfunction

  function automatic void put_rx_seen(logic value);
    flag_put.rx_seen = 1'b1;
    flag_out.rx_seen = value;
  endfunction

  // Restart the timeout of the target slot, in ticks of the state it waits in
  function automatic void restart(logic report);
    stamped   = 1'b1;
    row.stamp = report ? report_tick : xchg_tick;
  endfunction

  // Apply a TX-done of kind 0 to the exchange slot
  function automatic void transmitted();
    if (entry.xv && row_a.xstate == XS_WAIT && row_a.token == command.token &&
        !flags.txd_seen[slot_a]) begin
      touch(slot_a, row_a);
      restart(1'b0);
      if (command.status == TXS_ACKED) begin
        put_txd_seen(1'b1);
        if (flags.request[slot_a]) begin
          row.xstate = XS_FREE;
          flag_put.request = 1'b1;
          flag_out.request = 1'b0;
          burst.live = 1'b1;
          burst_write = 1'b1;
          word.xv = 1'b0;
          eval_set = 1'b1;
        end else begin
          tx_tag_put = 1'b1;
          tx_op = CLAIM_ASK;
        end
      end else if (command.status == TXS_SENT) begin
        bump.protocol = 1'b1;
      end else begin
        put_rx_seen(1'b0);
        clear_rx = 1'b1;
        rx_op = CLAIM_CANCEL;
        if (flags.can_retry[slot_a]) begin
          row.xstate = XS_RETRY;
          out_set = 1'b1;
        end else begin
          end_slot(XST_FAILED, !flags.request[slot_a], flags.local_done[slot_a]);
          if (flags.request[slot_a]) begin
            burst.closed = 1'b1;
            burst_write  = 1'b1;
          end
          word.xv   = 1'b0;
          word.last = row_a.token;
        end
      end
    end else begin
      count_class(command.token, entry.xv ? row_a.token : entry.last);
    end
  endfunction

  // Apply our acknowledgment of a peer frame to the open exchange it names, or keep it
  function automatic void acknowledged();
    logic hit0;
    logic hit1;
    hit0 = entry.rv0 && row_a.token == command.token && row_a.xstate == XS_WAIT &&
        !flags.txd_seen[slot_a];
    hit1 = entry.rv1 && row_b.token == command.token && row_b.xstate == XS_WAIT &&
        !flags.txd_seen[slot_b];
    if (hit0 || hit1) begin
      if (hit0) begin
        touch(slot_a, row_a);
      end else begin
        touch(slot_b, row_b);
      end
      restart(1'b0);
      if (command.status == TXS_SENT) begin
        put_txd_seen(1'b1);
        tx_tag_put = 1'b1;
        tx_op = CLAIM_ASK;
      end else begin
        end_slot(XST_FAILED, 1'b1, flags.local_done[target]);
        drop_lane(hit0);
        word.last = row.token;
      end
    end else if (b_ok && command.status == TXS_SENT && burst_in.live &&
                 (!burst_in.closed || frame_hold[entry.bslot]) && (burst_in.count == '0 ||
                                                                   classify(
            command.token, burst_in.newest
        ) == TC_NEWER)) begin
      // Keep an acknowledgment that overtook its frame until the frame opens
      // Entry 0 holds the newest, and the older entry of two is pushed out. A closed burst
      // keeps one only for the frame that waits for its lane.
      // An empty entry moves as zeros, because its row was never written
      burst.ack_valid = {burst_in.ack_valid[0], 1'b1};
      burst.ack_token = {burst_in.ack_valid[0] ? burst_in.ack_token[0] : '0, command.token};
      burst.ack_tag = {burst_in.ack_valid[0] ? burst_in.ack_tag[0] : '0, command.tag};
      burst_write = 1'b1;
      row1_write = 1'b1;
    end else begin
      count_class(command.token, entry.last);
    end
  endfunction

  // Apply a follow-up to the open exchange it names, then decide what a peer frame opens
  // The frame's counts pulse a cycle after the follow-up's, as two events of their own.
  function automatic void reported();
    logic hit0;
    logic hit1;
    logic ended0;
    logic ended1;
    logic older_report;
    logic accept;
    hit0 = command.fu_valid && entry.rv0 && row_a.token == command.fu_token &&
        (row_a.xstate == XS_WAIT || row_a.xstate == XS_REPORT) && !flags.report_seen[slot_a];
    hit1 = command.fu_valid && entry.rv1 && row_b.token == command.fu_token &&
        (row_b.xstate == XS_WAIT || row_b.xstate == XS_REPORT) && !flags.report_seen[slot_b];
    ended0 = 1'b0;
    ended1 = 1'b0;
    if (hit0 || hit1) begin
      if (hit0) begin
        touch(slot_a, row_a);
      end else begin
        touch(slot_b, row_b);
      end
      flag_put.report_seen = 1'b1;
      flag_out.report_seen = 1'b1;
      fu_write = 1'b1;
      if (row.xstate == XS_REPORT) begin
        end_slot(XST_COMPLETE, 1'b0, flags.local_done[target]);
        drop_lane(hit0);
        word.last = row.token;
        ended0 = hit0;
        ended1 = !hit0;
      end
    end else if (command.fu_valid) begin
      count_class(command.fu_token, entry.last);
    end

    if (command.event_kind == RXK_FRAME) begin
      accept = b_ok && burst_in.live && !burst_in.closed && burst_in.count < burst_in.limit;
      older_report = flags.report_seen[slot_a] || hit0;
      if (!accept) begin
        frame_bump.no_burst = 1'b1;
      end else if ((burst_in.count != '0 && command.token == burst_in.newest) ||
                   (entry.rv0 && !ended0 && row_a.token == command.token) ||
                   (entry.rv1 && !ended1 && row_b.token == command.token)) begin
        frame_bump.duplicate = 1'b1;
      end else begin
        // End the older of two open exchanges first, unless its follow-up has arrived, and
        // wait in the frame register at once when neither lane is free
        chain_cmd.slot = burst_in.second;
        chain_cmd.pass = PASS_LANE;
        if (entry.rv0 && entry.rv1 && !ended0 && !ended1 && !older_report) begin
          chain = 1'b1;
          chain_cmd.pass = PASS_DROP;
        end else if (!present[entry.bslot] || !present[burst_in.second]) begin
          chain = 1'b1;
        end else begin
          park = 1'b1;
        end
      end
    end
  endfunction

  // Open the frame's exchange in its lane, or wait in the frame register for a lane
  // A close taken while the frame waited does not stop it, because the frame came first.
  function automatic void take_lane();
    logic accept;
    logic [EARLY_ACKS-1:0] ack_hit;
    accept = b_ok && burst_in.live && !burst_in.aborted && burst_in.count < burst_in.limit;
    for (int e = 0; e < EARLY_ACKS; e++) begin
      ack_hit[e] = burst_in.ack_valid[e] && burst_in.ack_token[e] == command.token;
    end
    if (!accept) begin
      bump.no_burst = 1'b1;
    end else if (present[slot_a]) begin
      park = 1'b1;
    end else begin
      touch(slot_a, row_a);
      row.xstate  = XS_WAIT;
      row.token   = command.token;
      row.status  = XST_COMPLETE;
      row.retries = '0;
      restart(1'b0);
      flag_put = '1;
      flag_out = '0;
      flag_out.role = ROLE_INITIATOR;
      flag_out.member = flags.member[slot_a];
      flag_out.primary = flags.primary[slot_a];
      flag_out.rx_seen = 1'b1;
      flag_out.txd_seen = |ack_hit;
      clear_tx = 1'b1;
      clear_rx = 1'b1;
      tx_tag_put = 1'b1;
      tx_tag = '0;
      tx_op = CLAIM_CLEAR;
      rx_tag_put = 1'b1;
      rx_op = CLAIM_ASK;
      if (|ack_hit) begin
        tx_tag = ack_hit[0] ? burst_in.ack_tag[0] : burst_in.ack_tag[1];
        tx_op  = CLAIM_ASK;
      end

      // Keep only the acknowledgments of frames still to come
      for (int e = 0; e < EARLY_ACKS; e++) begin
        burst.ack_valid[e] = burst_in.ack_valid[e] &&
            classify(burst_in.ack_token[e], command.token) == TC_NEWER;
      end
      burst_write = 1'b1;
      add_lane = 1'b1;
      burst.count = burst_in.count + 1'b1;
      burst.newest = command.token;
      row0_write = 1'b1;
    end
  endfunction

  // Move the target slot to the end state
  function automatic void end_slot(xchg_status_e status, logic give_outcome, logic local_done);
    row.xstate = XS_END;
    row.status = status;
    rec_set = 1'b1;
    tx_op = CLAIM_CANCEL;
    rx_op = CLAIM_CANCEL;
    if (give_outcome && !local_done) begin
      out_set = 1'b1;
    end
  endfunction

  function automatic void abort_slot();
    if (present[slot_a] && !flags.ended[slot_a]) begin
      touch(slot_a, row_a);
      end_slot(XST_ABORTED, 1'b0, flags.local_done[slot_a]);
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

  // Look at one slot after a join answer, a timeout or a lane retiring
  // A sweep check that found the slot's wait too old ends it. A slot whose exchange-present
  // flag is clear reads as free, whatever its row still holds.
  function automatic void evaluate();
    xchg_status_e status;
    xstate_e state;
    logic expired;
    logic joined;
    expired = command.pass == PASS_SWEEP && sweep_expired;
    state   = present[slot_a] ? row_a.xstate : XS_FREE;
    joined  = flags.tx_joined[slot_a] && flags.rx_joined[slot_a];
    if (joined && flags.tx_ok[slot_a] && flags.rx_ok[slot_a]) begin
      status = flags.step[slot_a] ? XST_TB_STEP : XST_COMPLETE;
    end else begin
      status = XST_INVALID;
    end
    if (state == XS_WAIT && expired) begin
      touch(slot_a, row_a);
      end_slot(XST_TIMEOUT, !flags.request[slot_a], flags.local_done[slot_a]);
      if (flags.request[slot_a]) begin
        burst.closed = 1'b1;
        burst_write  = 1'b1;
      end
      forget();
    end else if (state == XS_REPORT && expired) begin
      touch(slot_a, row_a);
      end_slot(XST_NO_REPORT, 1'b0, flags.local_done[slot_a]);
      forget();
    end else if (state == XS_WAIT && joined && flags.tx_state[slot_a] == CL_NONE &&
                 flags.rx_state[slot_a] == CL_NONE) begin
      touch(slot_a, row_a);
      if (flags.role[slot_a] == ROLE_RESPONDER || status != XST_COMPLETE ||
          flags.report_seen[slot_a]) begin
        end_slot(status, 1'b1, flags.local_done[slot_a]);
        forget();
      end else begin
        row.xstate = XS_REPORT;
        flag_put.local_done = 1'b1;
        flag_out.local_done = 1'b1;
        out_set = 1'b1;
        restart(1'b1);
      end
    end else if (flags.primary[slot_a] && burst_in.closed && !flags.finish[slot_a] &&
                 state == XS_FREE && !present[row_a.partner] && !frame_hold[slot_a]) begin
      touch(slot_a, row_a);
      row.xstate = XS_END;
      flag_put.finish = 1'b1;
      flag_out.finish = 1'b1;
      // The outcome names the burst request, whose token the primary keeps from here on
      row.token = burst_in.token;
      // Keep the unused records in the stamp, which no sweep reads in the end state
      row.stamp = STAMP_W'(unused);
      out_set = !burst_in.aborted;
      if (word.bv && word.bslot == slot_a) begin
        word.bv = 1'b0;
      end
    end
  endfunction

  // Remove an ended slot from the table word
  function automatic void forget();
    if (word.xv && word.xslot == slot_a) begin
      word.xv = 1'b0;
    end
    drop_reference(slot_a);
    word.last = row_a.token;
  endfunction

endmodule
