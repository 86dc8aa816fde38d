// MAC event matcher

module swr_matcher
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 256,
    parameter bit HAS_INITIATOR = 1,
    // Fewer slots only for proofs, the builds use all of them
    parameter int unsigned SLOTS = XCHG_SLOTS
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // enable and tick belong to the scheduler
    input xchg_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    swr_vr_if.dst txdone,
    swr_vr_if.dst rx,
    swr_xchg_if.matcher xchg,
    swr_ftab_join_if.matcher ftab,
    swr_vr_if.src rec,
    input logic rec_accepted,
    swr_vr_if.src avg,
    input logic avg_floor_valid,
    input logic avg_floor_flag,
    output mtch_cnt_evt_t cnt_event,
    output logic sweep_busy
);

  typedef ftab.join_op_e join_op_t;

  mac_txdone_t txd_event;
  mac_rx_t rx_event;
  /* verilator lint_off UNUSEDSIGNAL */  // detection flags are not recorded
  join_rsp_t rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  // Slots as the ports and stage 2 read them, and their flags
  mslot_t [XCHG_SLOTS-1:0] slot_q;
  logic [XCHG_SLOTS-1:0] busy_q;
  logic [XCHG_SLOTS-1:0] eval_q;

  // Timeout checks, one busy slot at a time
  logic timeout_want;
  slot_t timeout_slot;
  logic timeout_turn;
  logic timeout_ready;
  logic take_timeout;
  logic last_timeout;
  logic timeout_expired;
  logic [STAMP_W-1:0] xchg_tick;
  logic [STAMP_W-1:0] report_tick;

  // Open queue, with its head in flops
  open_cmd_t open_head;
  logic head_valid;
  logic open_busy;
  logic open_queued;
  logic take_open;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic queue_we;
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocation for the open entering stage 2
  alloc_t alloc_next;
  alloc_t r2_alloc;

  // Burst table
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  mburst_t [BURSTS-1:0] burst_q;
  /* verilator lint_on UNUSEDSIGNAL */
  mburst_t s2_burst_in;
  logic [BURSTS-1:0] burst_used_q;
  logic [BURSTS-1:0] burst_end;
  logic s2_burst_write;
  burst_t s2_burst_index;
  logic s2_burst_claim;
  logic s2_row0_write;
  logic s2_row1_write;
  mburst_t s2_burst;

  // Slot store, read by stage 1 and written by stage 2
  logic [STAMP_W-1:0] check_stamp;
  logic store_idle;
  logic stamp_load;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic store_we;
  logic stamp_held;
  /* verilator lint_on UNUSEDSIGNAL */
  logic r1_rows;
  logic r1_touch;
  logic r2_loading;
  logic r2_first_act;

  // Pipeline
  logic can_issue;
  logic issue;
  cmd_t issue_cmd;
  logic take_abort;
  logic take_close;
  logic take_eval;
  logic take_rx;
  logic take_txd;
  logic take_lane;
  logic favor_rx;
  slot_t eval_pick;
  logic abort_busy;
  logic close_busy;
  logic r1_valid;
  logic r1_fresh;
  cmd_t r1_cmd;
  entry_t r1_entry;
  entry_t r1_word;
  logic r2_valid;
  logic s2_act;
  logic [1:0] r2_phase;
  cmd_t r2_cmd;
  entry_t r2_entry;
  entry_t s2_entry;
  logic s2_stall;
  logic s2_park;
  logic [XCHG_SLOTS-1:0] s2_park_lanes;
  logic [1:0] s2_next_phase;
  logic s2_write;
  slot_t s2_target;
  claim_op_t s2_tx_op;
  claim_op_t s2_rx_op;
  logic [XCHG_SLOTS-1:0] s2_target_hot;
  slot_write_t s2_put;
  /* verilator lint_off UNUSEDSIGNAL */  // delivery and claim fields are not written this way
  mslot_t s2_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [XCHG_SLOTS-1:0] s2_busy_set;
  logic s2_open_done;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic open_drop;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_refresh;
  logic s2_eval;
  logic s2_fu;
  logic s2_done;
  logic s2_abort_done;
  logic s2_close_done;
  bump_t bump;
  logic answer_unmatched;

  // Join answers and follow-ups through the slot data port
  logic rsp_take;
  logic tx_join;
  logic rx_join;
  logic fu_busy;
  logic rx_blocked;
  logic follow_step;
  logic seq_hold;
  logic seq_write;
  logic data_hold;
  logic data_written;
  slot_t data_written_slot;
  logic data_re;
  logic [DATA_AW-1:0] data_raddr;
  logic [DATA_W-1:0] data_rdata;

  // Session table read
  entry_t ram_rdata;

  // Emitter links
  logic [XCHG_SLOTS-1:0] rec_done;
  logic [XCHG_SLOTS-1:0] acc_done;
  logic [XCHG_SLOTS-1:0] avg_done;
  logic [XCHG_SLOTS-1:0] out_done;
  logic [XCHG_SLOTS-1:0] picked_tx;
  logic [XCHG_SLOTS-1:0] picked_rx;
  logic req_done;
  logic req_is_tx;
  logic req_cancel;
  xchg_rec_t rec_record;
  avg_xchg_t avg_value;

  // Retirement
  logic retire;
  slot_t retire_slot;

  // Peer frame waiting for a lane
  logic frame_wait;
  logic frame_wake;
  cmd_t frame_cmd;
  logic [XCHG_SLOTS-1:0] frame_lanes;
  logic [XCHG_SLOTS-1:0] lane_free;

  assign txd_event = txdone.data;
  assign rx_event  = rx.data;
  assign rsp       = ftab.rsp;

  // Take the join opcodes from the port's enum, which lists the RX claim, the TX claim and
  // the cancel in that order. Neither Verilator nor the proof's front end reads its labels
  // through the interface port, and the front end has no next() either.
  function automatic join_op_t join_op(logic cancel, logic claim_tx);
    join_op_t op;
    op = op.first();
    if (cancel) begin
      op = op.last();
    end else if (claim_tx) begin
      op = join_op_t'(op + 1'b1);
    end
    return op;
  endfunction

  // Slot words, flags and claims
  swr_matcher_slots #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .s2_write        (s2_write),
      .s2_target_hot   (s2_target_hot),
      .s2_put          (s2_put),
      .s2_slot         (s2_slot),
      .s2_tx_op        (s2_tx_op),
      .s2_rx_op        (s2_rx_op),
      .s2_busy_set     (s2_busy_set),
      .s2_eval         (s2_eval),
      .take_eval       (take_eval),
      .eval_pick       (eval_pick),
      .req_valid       (ftab.req_valid),
      .req_slot        (ftab.req_slot),
      .req_done        (req_done),
      .req_is_tx       (req_is_tx),
      .req_cancel      (req_cancel),
      .picked_tx       (picked_tx),
      .picked_rx       (picked_rx),
      .rsp_valid       (ftab.rsp_valid),
      .rsp             (rsp),
      .rsp_take        (rsp_take),
      .tx_join         (tx_join),
      .rx_join         (rx_join),
      .answer_unmatched(answer_unmatched),
      .rec_done        (rec_done),
      .acc_done        (acc_done),
      .avg_done        (avg_done),
      .out_done        (out_done),
      .slot_q          (slot_q),
      .busy_q          (busy_q),
      .eval_q          (eval_q),
      .retire          (retire),
      .retire_slot     (retire_slot),
      .burst_end       (burst_end)
  );

  // Queue every open
  swr_matcher_opens u_opens (
      .clk        (clk),
      .rst_n      (rst_n),
      .xchg       (xchg),
      .open_pop   (s2_open_done),
      .open_busy  (open_busy),
      .head_valid (head_valid),
      .open_head  (open_head),
      .open_queued(open_queued),
      .queue_we   (queue_we),
      .queue_full (queue_full)
  );

  // Choose the slots and burst entry an open would take
  always_comb begin
    logic [XCHG_SLOTS-1:0] free;
    logic [XCHG_SLOTS-1:0] rest;
    logic [XCHG_SLOTS-1:0] entries;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      free[i] = !busy_q[i] && i < SLOTS;
    end
    alloc_next.first = lowest(free);
    alloc_next.one_free = |free;
    rest = free & ~hot(alloc_next.first);
    alloc_next.second = lowest(rest);
    alloc_next.two_free = |rest;
    entries = '0;
    for (int k = 0; k < BURSTS; k++) begin
      entries[k] = !burst_used_q[k];
    end
    alloc_next.burst = BURST_W'(lowest(entries));
    alloc_next.burst_free = |entries;
  end

  // Pick one command per free pipeline
  // Every port is closed while reset is asserted, before the first edge clears the state
  // A command that reads or writes burst rows goes through stages 1 and 2 alone, so every row
  // read was written at least a cycle before.
  // A timeout check takes every second issue while others wait, and goes through the stages
  // alone once the store's writes have landed, so it reads the stamp that stage 2 wrote last.
  assign timeout_turn = timeout_want && !last_timeout;
  assign can_issue = rst_n && !sweep_busy && !r2_valid && !(r1_valid && r1_touch) && !timeout_turn;
  assign timeout_ready = rst_n && !sweep_busy && !r1_valid && !r2_valid && store_idle;
  assign take_timeout = timeout_ready && timeout_want &&
      !(take_open || take_abort || take_close || take_eval || take_rx || take_lane || take_txd);
  assign eval_pick = lowest(eval_q);
  assign take_open = can_issue && head_valid && !open_busy;
  // An open in the same cycle as the abort or close reaches the table first
  // An abort or a close also waits while a peer frame waits for its lane, so that a frame
  // taken before the close still opens its exchange before the burst ends.
  assign take_abort = can_issue && !open_queued && !xchg.open_valid && !frame_wait &&
      xchg.abort_valid && !abort_busy;
  assign take_close = can_issue && !open_queued && !xchg.open_valid && !frame_wait &&
      !take_abort && xchg.close_valid && !close_busy;

  // Wake a waiting frame once one of its burst's lanes holds no exchange
  always_comb begin
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      lane_free[i] = slot_q[i].xstate == XS_FREE;
    end
  end

  assign frame_wake = frame_wait && |(frame_lanes & lane_free);

  // The waiting frame's lane pass takes the RX port's turn
  always_comb begin
    logic internal;
    logic rx_side;
    internal = open_queued || (xchg.abort_valid && !abort_busy && !frame_wait) ||
        (xchg.close_valid && !close_busy && !frame_wait);
    take_eval = can_issue && !internal && |eval_q;
    rx_blocked = fu_busy && rx_event.fu_valid;
    rx_side = frame_wait ? frame_wake : rx.valid && !rx_blocked;
    rx.ready = can_issue && !internal && !(|eval_q) && !frame_wait && !rx_blocked &&
        (!txdone.valid || favor_rx);
    take_lane = can_issue && !internal && !(|eval_q) && frame_wake && (!txdone.valid || favor_rx);
    txdone.ready = can_issue && !internal && !(|eval_q) && (!rx_side || !favor_rx);
  end

  assign take_rx = rx.valid && rx.ready;
  assign take_txd = txdone.valid && txdone.ready;
  assign issue = take_open || take_abort || take_close || take_eval || take_rx || take_lane ||
      take_txd || take_timeout;

  always_comb begin
    issue_cmd = '0;
    if (take_open) begin
      issue_cmd.kind = CMD_OPEN;
      issue_cmd.session = open_head.session;
    end else if (take_abort) begin
      issue_cmd.kind = CMD_ABORT;
      issue_cmd.session = xchg.abort_session;
    end else if (take_close) begin
      issue_cmd.kind = CMD_CLOSE;
      issue_cmd.session = xchg.close_session;
    end else if (take_eval) begin
      issue_cmd.kind = CMD_EVAL;
      issue_cmd.session = slot_q[eval_pick].session;
      issue_cmd.slot = eval_pick;
      issue_cmd.burst = slot_q[eval_pick].burst;
    end else if (take_timeout) begin
      issue_cmd.kind = CMD_SWEEP;
      issue_cmd.session = slot_q[timeout_slot].session;
      issue_cmd.slot = timeout_slot;
      issue_cmd.burst = slot_q[timeout_slot].burst;
    end else if (take_lane) begin
      issue_cmd = frame_cmd;
      issue_cmd.resume = 1'b1;
    end else if (take_rx) begin
      issue_cmd.kind = CMD_RX;
      issue_cmd.session = rx_event.session;
      issue_cmd.token = rx_event.token;
      issue_cmd.tag = rx_event.tag;
      issue_cmd.event_kind = rx_event.kind;
      issue_cmd.fu_valid = rx_event.fu_valid;
      issue_cmd.fu_token = rx_event.fu_token;
    end else begin
      issue_cmd.kind = CMD_TXD;
      issue_cmd.session = txd_event.session;
      issue_cmd.token = txd_event.token;
      issue_cmd.tag = txd_event.tag;
      issue_cmd.event_kind = {1'b0, txd_event.kind};
      issue_cmd.status = txd_event.status;
    end
  end

  // Track the host requests, the open in flight and the MAC turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_busy <= 1'b0;
      close_busy <= 1'b0;
      open_busy <= 1'b0;
      favor_rx <= 1'b0;
      last_timeout <= 1'b0;
    end else begin
      if (issue) begin
        last_timeout <= take_timeout;
      end
      if (take_abort) begin
        abort_busy <= 1'b1;
      end else if (s2_abort_done) begin
        abort_busy <= 1'b0;
      end
      if (take_close) begin
        close_busy <= 1'b1;
      end else if (s2_close_done) begin
        close_busy <= 1'b0;
      end
      if (take_open) begin
        open_busy <= 1'b1;
      end else if (s2_open_done) begin
        open_busy <= 1'b0;
      end
      if (take_rx || take_lane) begin
        favor_rx <= 1'b0;
      end else if (take_txd) begin
        favor_rx <= 1'b1;
      end
    end
  end

  // Hold a peer frame that found no free lane until its lane pass issues
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_wait <= 1'b0;
    end else if (s2_done && s2_park) begin
      frame_wait <= 1'b1;
    end else if (take_lane) begin
      frame_wait <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (s2_done && s2_park) begin
      frame_cmd <= r2_cmd;
      frame_cmd.fu_valid <= 1'b0;
      frame_lanes <= s2_park_lanes;
    end
  end

  assign xchg.abort_ready = rst_n && s2_abort_done;
  assign xchg.close_ready = rst_n && s2_close_done;

  // Session table
  swr_matcher_table #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .read         (issue),
      .read_session (issue_cmd.session),
      .write        (s2_act),
      .write_session(r2_cmd.session),
      .write_entry  (s2_entry),
      .rdata        (ram_rdata),
      .sweep_busy   (sweep_busy)
  );

  // Take the word written by stage 2 for the same session
  always_comb begin
    r1_word = r1_fresh ? entry_t'(ram_rdata) : r1_entry;
    if (r2_valid && r2_cmd.session == r1_cmd.session) begin
      r1_word = s2_entry;
    end
  end

  assign s2_act  = r2_valid && !r2_loading;
  assign s2_done = s2_act && !s2_stall;

  // Find the commands that read the session's burst rows
  always_comb begin
    r1_rows = 1'b0;
    if (HAS_INITIATOR) begin
      case (r1_cmd.kind)
        CMD_OPEN: r1_rows = open_head.retry;
        CMD_TXD:  r1_rows = r1_cmd.event_kind[0] != TXK_FRAME;
        CMD_RX:   r1_rows = r1_cmd.event_kind != RXK_RESPONSE;
        CMD_EVAL: r1_rows = slot_q[r1_cmd.slot].primary;
        default:  r1_rows = 1'b0;
      endcase
    end
  end

  assign r1_touch = r1_rows || r1_cmd.kind == CMD_SWEEP ||
      (HAS_INITIATOR && r1_cmd.kind == CMD_OPEN && !open_head.retry &&
       open_head.role == ROLE_INITIATOR);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_fresh <= 1'b0;
      r2_valid <= 1'b0;
      r2_phase <= '0;
      r2_loading <= 1'b0;
      r2_first_act <= 1'b0;
    end else begin
      r2_first_act <= r2_loading;
      if (issue) begin
        r1_valid <= 1'b1;
        r1_fresh <= 1'b1;
      end else if (r1_valid && (!r2_valid || s2_done)) begin
        r1_valid <= 1'b0;
      end else begin
        r1_fresh <= 1'b0;
      end
      if (r2_loading) begin
        r2_loading <= 1'b0;
      end else if (r2_valid && s2_stall) begin
        r2_phase <= s2_next_phase;
      end else begin
        r2_valid   <= r1_valid;
        r2_phase   <= r1_cmd.resume ? STEP_OPEN : '0;
        r2_loading <= r1_valid && r1_rows;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r1_cmd <= issue_cmd;
    end
    r1_entry <= r1_word;
    if (r2_loading || (r2_valid && s2_stall)) begin
      r2_entry <= s2_entry;
    end else begin
      r2_cmd   <= r1_cmd;
      r2_entry <= r1_word;
      r2_alloc <= alloc_next;
    end
  end

  swr_matcher_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .xchg_timeout  (cfg.xchg_timeout),
      .report_timeout(cfg.report_timeout),
      .busy          (busy_q),
      .take          (take_timeout),
      .want          (timeout_want),
      .slot          (timeout_slot),
      .xchg_tick     (xchg_tick),
      .report_tick   (report_tick),
      .check_wait    (slot_q[r2_cmd.slot].xstate == XS_WAIT),
      .check_report  (slot_q[r2_cmd.slot].xstate == XS_REPORT),
      .check_stamp   (check_stamp),
      .check_expired (timeout_expired)
  );

  swr_matcher_exec #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_exec (
      .valid           (s2_act),
      .phase           (r2_phase),
      .command_in      (r2_cmd),
      .entry_in        (r2_entry),
      .open_in         (open_head),
      .alloc           (r2_alloc),
      .slot_q          (slot_q),
      .burst_in        (s2_burst_in),
      .sweep_expired   (timeout_expired),
      .burst_write     (s2_burst_write),
      .burst_index     (s2_burst_index),
      .burst_out       (s2_burst),
      .burst_claim     (s2_burst_claim),
      .burst_row0_write(s2_row0_write),
      .burst_row1_write(s2_row1_write),
      .busy_set        (s2_busy_set),
      .open_done       (s2_open_done),
      .open_drop       (open_drop),
      .write           (s2_write),
      .target          (s2_target),
      .target_hot      (s2_target_hot),
      .slot_write      (s2_put),
      .slot_out        (s2_slot),
      .tx_op           (s2_tx_op),
      .rx_op           (s2_rx_op),
      .refresh         (s2_refresh),
      .eval_set        (s2_eval),
      .fu_write        (s2_fu),
      .entry_out       (s2_entry),
      .bump            (bump),
      .stall           (s2_stall),
      .park            (s2_park),
      .park_lanes      (s2_park_lanes),
      .next_phase      (s2_next_phase),
      .abort_done      (s2_abort_done),
      .close_done      (s2_close_done)
  );

  // Hold follow-up stamps from issue until stage 2 has placed them
  assign follow_step = s2_act && r2_cmd.kind == CMD_RX && r2_cmd.fu_valid && r2_phase == 2'd0;

  // An open writes burst_seq and the averaging slot into each slot's TX word as it takes it
  assign seq_hold = s2_act && r2_cmd.kind == CMD_OPEN && !open_head.retry;
  assign seq_write = seq_hold && ((open_head.role == ROLE_RESPONDER) ? r2_alloc.one_free :
      HAS_INITIATOR && r2_alloc.two_free && r2_alloc.burst_free);

  swr_matcher_data u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_hold    (seq_hold),
      .seq_write   (seq_write),
      .seq_slot    ((r2_phase == 2'd1) ? r2_alloc.second : r2_alloc.first),
      .seq_value   (BURST_SEQ_W'(open_head.burst_seq)),
      .seq_avg     ((open_head.role == ROLE_RESPONDER) ? '0 : open_head.avg_slot),
      .follow_take (take_rx && rx_event.fu_valid),
      .follow_ta   (rx_event.fu_ta),
      .follow_tb   (rx_event.fu_tb),
      .follow_step (follow_step),
      .follow_hit  (s2_fu),
      .follow_slot (s2_target),
      .follow_busy (fu_busy),
      .rsp_valid   (ftab.rsp_valid),
      .rsp         (rsp),
      .tx_join     (tx_join),
      .rx_join     (rx_join),
      .rsp_ready   (ftab.rsp_ready),
      .rsp_take    (rsp_take),
      .data_hold   (data_hold),
      .written     (data_written),
      .written_slot(data_written_slot),
      .re          (data_re),
      .raddr       (data_raddr),
      .rdata       (data_rdata)
  );

  // Burst flags and rows, and the slot store
  swr_matcher_store #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_store (
      .clk         (clk),
      .rst_n       (rst_n),
      .burst_end   (burst_end),
      .act         (s2_act),
      .burst_write (s2_burst_write),
      .burst_claim (s2_burst_claim),
      .burst_index (s2_burst_index),
      .burst_out   (s2_burst),
      .row0_write  (s2_row0_write),
      .row1_write  (s2_row1_write),
      .stamp_load  (stamp_load),
      .stamp_slot  (s2_target),
      .stamp_report(r2_cmd.kind == CMD_EVAL),
      .xchg_tick   (xchg_tick),
      .report_tick (report_tick),
      .r1_valid    (r1_valid),
      .r1_bidx     (pass_burst(r1_cmd.kind, r1_cmd.burst, r1_word.bidx)),
      .r1_rows     (r1_rows),
      .r1_check    (r1_cmd.kind == CMD_SWEEP),
      .r1_slot     (r1_cmd.slot),
      .r1_move     (!r2_valid || s2_done),
      .r2_loading  (r2_loading),
      .r2_first_act(r2_first_act),
      .r2_bidx     (pass_burst(r2_cmd.kind, r2_cmd.burst, r2_entry.bidx)),
      .bursts      (burst_q),
      .burst_used  (burst_used_q),
      .burst_in    (s2_burst_in),
      .check_stamp (check_stamp),
      .store_idle  (store_idle),
      .store_we    (store_we),
      .stamp_held  (stamp_held)
  );

  assign stamp_load = s2_act && s2_write && s2_refresh;

  // Return credits
  assign xchg.credit_valid = rst_n && retire &&
      (slot_q[retire_slot].finish || !slot_q[retire_slot].member);
  assign xchg.credit_count = (retire && slot_q[retire_slot].finish) ? 2'd2 :
      (retire && !slot_q[retire_slot].member) ? 2'd1 : 2'd0;

  // Signal discards and errors to the counter file
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_event <= '0;
    end else begin
      cnt_event.duplicate <= bump.duplicate;
      cnt_event.stale <= bump.stale;
      cnt_event.out_of_order <= bump.newer;
      cnt_event.no_burst <= bump.no_burst;
      cnt_event.join_unmatched <= answer_unmatched;
      cnt_event.protocol <= bump.protocol;
    end
  end

  swr_matcher_emit #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .slots            (slot_q),
      .data_hold        (data_hold),
      .data_written     (data_written),
      .data_written_slot(data_written_slot),
      .data_re          (data_re),
      .data_raddr       (data_raddr),
      .data_rdata       (data_rdata),
      .rec_valid        (rec.valid),
      .rec_ready        (rec.ready),
      .rec_data         (rec_record),
      .rec_accepted     (rec_accepted),
      .rec_done         (rec_done),
      .acc_done         (acc_done),
      .avg_valid        (avg.valid),
      .avg_ready        (avg.ready),
      .avg_data         (avg_value),
      .avg_done         (avg_done),
      .floor_valid      (avg_floor_valid),
      .floor_flag       (avg_floor_flag),
      .out_valid        (xchg.out_valid),
      .out_ready        (xchg.out_ready),
      .out_session      (xchg.out_session),
      .out_gen          (xchg.out_gen),
      .out_token        (xchg.out_token),
      .out_kind         (xchg.out_kind),
      .out_fu_valid     (xchg.out_fu_valid),
      .out_fu_t1        (xchg.out_fu_t1),
      .out_fu_t4        (xchg.out_fu_t4),
      .out_done         (out_done),
      .req_valid        (ftab.req_valid),
      .req_ready        (ftab.req_ready),
      .req_cancel       (req_cancel),
      .req_tag          (ftab.req_tag),
      .req_slot         (ftab.req_slot),
      .picked_tx        (picked_tx),
      .picked_rx        (picked_rx),
      .req_done         (req_done),
      .req_is_tx        (req_is_tx)
  );

  assign ftab.req_op = join_op(req_cancel, req_is_tx);
  assign rec.data = rec_record;
  assign avg.data = avg_value;

endmodule
