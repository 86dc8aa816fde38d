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

  // Slot flags, tags and checks
  sflags_t flags;
  tag_t [XCHG_SLOTS-1:0] tx_tag;
  tag_t [XCHG_SLOTS-1:0] rx_tag;
  logic [XCHG_SLOTS-1:0] eval_q;
  logic [XCHG_SLOTS-1:0] retire_want;

  // Timeout checks, one busy slot at a time
  logic timeout_want;
  slot_t timeout_slot;
  logic take_timeout;
  logic timeout_expired;
  logic [STAMP_W-1:0] xchg_tick;
  logic [STAMP_W-1:0] report_tick;

  // Open queue, with its head in flops
  open_cmd_t open_head;
  logic head_valid;
  logic open_busy;
  logic open_queued;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic queue_we;
  logic queue_full;
  /* verilator lint_on UNUSEDSIGNAL */

  // Allocation for an open, kept from a burst's first pass for its second
  alloc_t alloc_next;
  alloc_t alloc_q;
  alloc_t alloc;

  // Burst flags
  burst_flags_t [BURSTS-1:0] burst_flags;
  logic [BURSTS-1:0] burst_used;
  logic [BURSTS-1:0] burst_end;

  // Stage 0
  logic issue;
  cmd_t issue_cmd;
  logic take_eval;
  logic take_rx;
  slot_t eval_pick;

  // Stages 1 and 2
  logic pipe_busy;
  logic s2_act;
  cmd_t r2_cmd;
  entry_t r2_entry;
  srow_t r2_row_a;
  slot_t r2_slot_a;
  srow_t r2_row_b;
  slot_t r2_slot_b;
  burst_row0_t r2_row0;
  burst_row1_t r2_row1;
  logic table_re;
  session_t table_session;
  entry_t table_rdata;
  logic store_re;
  logic [STORE_AW-1:0] store_raddr;
  logic [STORE_W-1:0] store_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic store_idle;
  logic store_we;
  logic open_drop;
  /* verilator lint_on UNUSEDSIGNAL */

  // Stage 2's act
  logic s2_write;
  slot_t s2_target;
  srow_t s2_row;
  sflag_t s2_flag;
  sflag_put_t s2_put;
  claim_op_t s2_tx_op;
  claim_op_t s2_rx_op;
  logic s2_tx_tag_put;
  tag_t s2_tx_tag;
  logic s2_rx_tag_put;
  tag_t s2_rx_tag;
  logic s2_clear_tx;
  logic s2_clear_rx;
  logic s2_rec_set;
  logic s2_out_set;
  logic [XCHG_SLOTS-1:0] s2_busy_set;
  logic s2_eval_set;
  slot_t s2_eval_slot;
  logic s2_entry_write;
  entry_t s2_entry;
  logic s2_burst_write;
  logic s2_burst_claim;
  burst_t s2_burst_index;
  mburst_t s2_burst;
  logic s2_row0_write;
  logic s2_row1_write;
  bump_t bump;
  bump_t frame_bump;
  bump_t frame_bump_q;
  logic s2_chain;
  cmd_t s2_chain_cmd;
  logic s2_park;
  logic [XCHG_SLOTS-1:0] s2_park_lanes;
  logic s2_fu;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic s2_stamped;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_open_done;
  logic s2_abort_done;
  logic s2_close_done;
  logic retire_act;
  logic retire_pass;
  logic retire_end;
  slot_t retire_slot;
  slot_t retire_partner;
  burst_t retire_burst;
  logic [COUNT_W-1:0] retire_unused;
  logic [XCHG_SLOTS-1:0] retire_later;
  logic end_known;
  slot_t end_slot;
  slot_t end_partner;
  burst_t end_burst;
  logic [COUNT_W-1:0] end_unused;
  logic end_retired;
  logic credit_valid;
  logic record_act;
  logic outcome_act;
  rec_info_t record_info;
  out_info_t outcome_info;

  // Join answers and follow-ups through the slot data port
  logic rsp_take;
  logic tx_join;
  logic rx_join;
  logic answer_unmatched;
  logic fu_busy;
  logic follow_step;
  logic seq_hold;
  logic seq_write;
  logic data_hold;
  logic data_written;
  slot_t data_written_slot;
  logic data_re;
  logic [DATA_AW-1:0] data_raddr;
  logic [DATA_W-1:0] data_rdata;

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
  logic record_want;
  slot_t record_slot;
  logic record_avg;
  logic outcome_want;
  slot_t outcome_slot;

  // Peer frame waiting for a lane
  /* verilator lint_off UNUSEDSIGNAL */  // read by the checker
  logic frame_wait;
  /* verilator lint_on UNUSEDSIGNAL */
  logic frame_held;
  logic [XCHG_SLOTS-1:0] frame_hold;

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

  // Slot flags and claims
  swr_matcher_slots #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_slots (
      .clk             (clk),
      .rst_n           (rst_n),
      .s2_write        (s2_write),
      .s2_target       (s2_target),
      .s2_row          (s2_row),
      .s2_flag         (s2_flag),
      .s2_put          (s2_put),
      .s2_tx_op        (s2_tx_op),
      .s2_rx_op        (s2_rx_op),
      .s2_tx_tag_put   (s2_tx_tag_put),
      .s2_tx_tag       (s2_tx_tag),
      .s2_rx_tag_put   (s2_rx_tag_put),
      .s2_rx_tag       (s2_rx_tag),
      .s2_clear_tx     (s2_clear_tx),
      .s2_clear_rx     (s2_clear_rx),
      .s2_rec_set      (s2_rec_set),
      .s2_out_set      (s2_out_set),
      .s2_busy_set     (s2_busy_set),
      .s2_eval_set     (s2_eval_set),
      .s2_eval_slot    (s2_eval_slot),
      .take_eval       (take_eval),
      .eval_pick       (eval_pick),
      .retire_act      (retire_act),
      .retire_slot     (retire_slot),
      .retire_partner  (retire_partner),
      .retire_burst    (retire_burst),
      .retire_want     (retire_want),
      .credit_valid    (credit_valid),
      .credit_count    (xchg.credit_count),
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
      .flags           (flags),
      .tx_tag          (tx_tag),
      .rx_tag          (rx_tag),
      .eval_q          (eval_q),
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
      free[i] = !flags.busy[i] && i < SLOTS;
    end
    alloc_next.first = lowest(free);
    alloc_next.one_free = |free;
    rest = free & ~hot(alloc_next.first);
    alloc_next.second = lowest(rest);
    alloc_next.two_free = |rest;
    entries = '0;
    for (int k = 0; k < BURSTS; k++) begin
      entries[k] = !burst_used[k];
    end
    alloc_next.burst = BURST_W'(lowest(entries));
    alloc_next.burst_free = |entries;
  end

  always_ff @(posedge clk) begin
    if (s2_act && r2_cmd.pass == PASS_OPEN) begin
      alloc_q <= alloc_next;
    end
  end

  assign alloc = (r2_cmd.pass == PASS_SECOND) ? alloc_q : alloc_next;

  // Issue one pass at a time
  swr_matcher_issue u_issue (
      .clk          (clk),
      .rst_n        (rst_n),
      .sweep_busy   (sweep_busy),
      .pipe_busy    (pipe_busy),
      .timeout_want (timeout_want),
      .timeout_slot (timeout_slot),
      .head_valid   (head_valid),
      .open_head    (open_head),
      .open_queued  (open_queued),
      .open_valid   (xchg.open_valid),
      .abort_valid  (xchg.abort_valid),
      .abort_session(xchg.abort_session),
      .close_valid  (xchg.close_valid),
      .close_session(xchg.close_session),
      .retire_later (retire_later),
      .eval_q       (eval_q),
      .record_want  (record_want),
      .record_slot  (record_slot),
      .record_avg   (record_avg),
      .outcome_want (outcome_want),
      .outcome_slot (outcome_slot),
      .present      (flags.present),
      .fu_busy      (fu_busy),
      .rx_valid     (rx.valid),
      .rx_ready     (rx.ready),
      .rx_event     (rx_event),
      .txd_valid    (txdone.valid),
      .txd_ready    (txdone.ready),
      .txd_event    (txd_event),
      .s2_act       (s2_act),
      .s2_chain     (s2_chain),
      .s2_chain_cmd (s2_chain_cmd),
      .s2_park      (s2_park),
      .s2_park_lanes(s2_park_lanes),
      .r2_cmd       (r2_cmd),
      .s2_abort_done(s2_abort_done),
      .s2_close_done(s2_close_done),
      .s2_open_done (s2_open_done),
      .issue        (issue),
      .issue_cmd    (issue_cmd),
      .take_timeout (take_timeout),
      .take_eval    (take_eval),
      .eval_pick    (eval_pick),
      .take_rx      (take_rx),
      .open_busy    (open_busy),
      .frame_wait   (frame_wait),
      .frame_held   (frame_held),
      .frame_hold   (frame_hold)
  );

  assign xchg.abort_ready = rst_n && s2_abort_done;
  assign xchg.close_ready = rst_n && s2_close_done;

  // Session table
  swr_matcher_table #(
      .NUM_SESSIONS(NUM_SESSIONS)
  ) u_table (
      .clk          (clk),
      .rst_n        (rst_n),
      .read         (table_re),
      .read_session (table_session),
      .write        (s2_entry_write),
      .write_session(slot_first(r2_cmd.pass) ? r2_row_a.session : r2_cmd.session),
      .write_entry  (s2_entry),
      .rdata        (table_rdata),
      .sweep_busy   (sweep_busy)
  );

  // Read the rows of each pass, one store row a cycle
  swr_matcher_pipe u_pipe (
      .clk          (clk),
      .rst_n        (rst_n),
      .issue        (issue),
      .issue_cmd    (issue_cmd),
      .table_re     (table_re),
      .table_session(table_session),
      .table_rdata  (table_rdata),
      .store_re     (store_re),
      .store_raddr  (store_raddr),
      .store_rdata  (store_rdata),
      .present      (flags.present),
      .busy         (pipe_busy),
      .act          (s2_act),
      .cmd          (r2_cmd),
      .entry        (r2_entry),
      .row_a        (r2_row_a),
      .slot_a       (r2_slot_a),
      .row_b        (r2_row_b),
      .slot_b       (r2_slot_b),
      .row0         (r2_row0),
      .row1         (r2_row1)
  );

  swr_matcher_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .xchg_timeout  (cfg.xchg_timeout),
      .report_timeout(cfg.report_timeout),
      .busy          (flags.busy),
      .take          (take_timeout),
      .want          (timeout_want),
      .slot          (timeout_slot),
      .xchg_tick     (xchg_tick),
      .report_tick   (report_tick),
      .check_wait    (flags.present[r2_slot_a] && r2_row_a.xstate == XS_WAIT),
      .check_report  (flags.present[r2_slot_a] && r2_row_a.xstate == XS_REPORT),
      .check_stamp   (r2_row_a.stamp),
      .check_expired (timeout_expired)
  );

  swr_matcher_exec #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_exec (
      .act          (s2_act),
      .command      (r2_cmd),
      .entry        (r2_entry),
      .row_a        (r2_row_a),
      .slot_a       (r2_slot_a),
      .row_b        (r2_row_b),
      .slot_b       (r2_slot_b),
      .row0         (r2_row0),
      .row1         (r2_row1),
      .flags        (flags),
      .burst_flags  (burst_flags),
      .burst_used   (burst_used),
      .open_in      (open_head),
      .alloc        (alloc),
      .xchg_tick    (xchg_tick),
      .report_tick  (report_tick),
      .sweep_expired(timeout_expired),
      .frame_held   (frame_held),
      .frame_hold   (frame_hold),
      .write        (s2_write),
      .target       (s2_target),
      .row_out      (s2_row),
      .flag_out     (s2_flag),
      .flag_put     (s2_put),
      .tx_op        (s2_tx_op),
      .rx_op        (s2_rx_op),
      .tx_tag_put   (s2_tx_tag_put),
      .tx_tag       (s2_tx_tag),
      .rx_tag_put   (s2_rx_tag_put),
      .rx_tag       (s2_rx_tag),
      .clear_tx     (s2_clear_tx),
      .clear_rx     (s2_clear_rx),
      .rec_set      (s2_rec_set),
      .out_set      (s2_out_set),
      .busy_set     (s2_busy_set),
      .eval_set     (s2_eval_set),
      .eval_slot    (s2_eval_slot),
      .entry_write  (s2_entry_write),
      .entry_out    (s2_entry),
      .burst_write  (s2_burst_write),
      .burst_claim  (s2_burst_claim),
      .burst_index  (s2_burst_index),
      .burst_out    (s2_burst),
      .row0_write   (s2_row0_write),
      .row1_write   (s2_row1_write),
      .bump         (bump),
      .frame_bump   (frame_bump),
      .chain        (s2_chain),
      .chain_cmd    (s2_chain_cmd),
      .park         (s2_park),
      .park_lanes   (s2_park_lanes),
      .fu_write     (s2_fu),
      .stamped      (s2_stamped),
      .open_done    (s2_open_done),
      .open_drop    (open_drop),
      .abort_done   (s2_abort_done),
      .close_done   (s2_close_done)
  );

  // Hand over a slot's fields with its retirement, record and outcome passes
  // Retire a burst whose end outcome has just been taken at once, from the outcome register,
  // so that its credits follow the outcome in the next cycle. Every other slot retires by a
  // pass, which re-checks the slot in its act cycle.
  assign retire_pass = s2_act && r2_cmd.pass == PASS_RETIRE && retire_want[r2_slot_a];
  assign retire_end = end_known && flags.finish[end_slot] && retire_want[end_slot] &&
      !(s2_act && r2_cmd.pass == PASS_RETIRE);
  assign retire_later = retire_want & ~((end_known && flags.finish[end_slot]) ? hot(end_slot) : '0);
  assign retire_act = retire_pass || retire_end;
  assign retire_slot = retire_end ? end_slot : r2_slot_a;
  assign retire_partner = retire_end ? end_partner : r2_row_a.partner;
  assign retire_burst = retire_end ? end_burst : r2_row_a.burst;
  assign retire_unused = retire_end ? end_unused : r2_row_a.stamp[COUNT_W-1:0];
  assign end_retired = retire_act && flags.finish[retire_slot] && retire_slot == end_slot;
  assign record_act = s2_act && r2_cmd.pass == PASS_RECORD;
  assign outcome_act = s2_act && r2_cmd.pass == PASS_OUTCOME;

  always_comb begin
    record_info.session = r2_row_a.session;
    record_info.token = r2_row_a.token;
    record_info.status = r2_row_a.status;
    record_info.retries = r2_row_a.retries;
    record_info.role = role_e'(flags.role[r2_slot_a]);
    record_info.averaged = HAS_INITIATOR && flags.role[r2_slot_a] == ROLE_INITIATOR &&
        !flags.request[r2_slot_a] && !flags.finish[r2_slot_a];
    record_info.request = flags.request[r2_slot_a];
    record_info.tx_valid = flags.tx_joined[r2_slot_a] && flags.tx_ok[r2_slot_a];
    record_info.rx_valid = flags.rx_joined[r2_slot_a] && flags.rx_ok[r2_slot_a];
    record_info.rx_joined = flags.rx_joined[r2_slot_a];
    record_info.report_seen = flags.report_seen[r2_slot_a];
    outcome_info.session = r2_row_a.session;
    outcome_info.gen = r2_row_a.gen;
    outcome_info.token = r2_row_a.token;
    outcome_info.kind = flags.finish[r2_slot_a] ? OUT_BURST_END :
        (r2_row_a.xstate == XS_RETRY) ? OUT_RETRY : OUT_NEXT;
    outcome_info.stamps = flags.complete[r2_slot_a];
    outcome_info.partner = r2_row_a.partner;
    outcome_info.burst = r2_row_a.burst;
    outcome_info.unused = r2_row_a.stamp[COUNT_W-1:0];
  end

  // Hold follow-up stamps from issue until stage 2 has placed them
  assign follow_step = s2_act && r2_cmd.pass == PASS_REPORT && r2_cmd.rx && r2_cmd.fu_valid;

  // An open writes burst_seq and the averaging slot into each slot's TX word as it takes it
  assign seq_hold = s2_act && (r2_cmd.pass == PASS_OPEN || r2_cmd.pass == PASS_SECOND);
  assign seq_write = seq_hold && ((open_head.role == ROLE_RESPONDER) ? alloc.one_free :
      HAS_INITIATOR && alloc.two_free && alloc.burst_free);

  swr_matcher_data u_data (
      .clk         (clk),
      .rst_n       (rst_n),
      .seq_hold    (seq_hold),
      .seq_write   (seq_write),
      .seq_slot    ((r2_cmd.pass == PASS_SECOND) ? alloc.second : alloc.first),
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

  // Slot store and burst flags
  swr_matcher_store #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_store (
      .clk        (clk),
      .rst_n      (rst_n),
      .burst_end  (burst_end),
      .act        (s2_act),
      .row_write  (s2_write),
      .row_slot   (s2_target),
      .row_data   (s2_row),
      .burst_write(s2_burst_write),
      .burst_claim(s2_burst_claim),
      .burst_index(s2_burst_index),
      .burst_out  (s2_burst),
      .row0_write (s2_row0_write),
      .row1_write (s2_row1_write),
      .re         (store_re),
      .raddr      (store_raddr),
      .rdata      (store_rdata),
      .burst_flags(burst_flags),
      .burst_used (burst_used),
      .store_idle (store_idle),
      .store_we   (store_we)
  );

  // Signal discards and errors to the counter file
  // A peer frame's own count comes a cycle after its follow-up's, as an event of its own.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_event <= '0;
      frame_bump_q <= '0;
    end else begin
      frame_bump_q <= frame_bump;
      cnt_event.duplicate <= bump.duplicate || frame_bump_q.duplicate;
      cnt_event.stale <= bump.stale || frame_bump_q.stale;
      cnt_event.out_of_order <= bump.newer || frame_bump_q.newer;
      cnt_event.no_burst <= bump.no_burst || frame_bump_q.no_burst;
      cnt_event.join_unmatched <= answer_unmatched;
      cnt_event.protocol <= bump.protocol || frame_bump_q.protocol;
    end
  end

  swr_matcher_emit #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_emit (
      .clk              (clk),
      .rst_n            (rst_n),
      .flags            (flags),
      .tx_tag           (tx_tag),
      .rx_tag           (rx_tag),
      .record_want      (record_want),
      .record_slot      (record_slot),
      .record_avg       (record_avg),
      .record_load      (record_act),
      .load_slot        (r2_slot_a),
      .load_avg         (r2_cmd.avg),
      .load_info        (record_info),
      .outcome_want     (outcome_want),
      .outcome_slot     (outcome_slot),
      .outcome_load     (outcome_act),
      .outcome_load_slot(r2_slot_a),
      .outcome_info     (outcome_info),
      .end_retired      (end_retired),
      .end_known        (end_known),
      .end_slot         (end_slot),
      .end_partner      (end_partner),
      .end_burst        (end_burst),
      .end_unused       (end_unused),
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

  assign xchg.credit_valid = rst_n && credit_valid;
  assign xchg.credit_records = (rst_n && credit_valid && flags.finish[retire_slot]) ?
      retire_unused : '0;
  assign ftab.req_op = join_op(req_cancel, req_is_tx);
  assign rec.data = rec_record;
  assign avg.data = avg_value;

endmodule
