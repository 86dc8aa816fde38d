// Session scheduler

module swr_sched
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 256,
    parameter int unsigned WHEEL_SLOTS = 256,
    parameter bit HAS_INITIATOR = 1
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // the timeouts belong to the matcher
    input xchg_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    swr_vr_if.src mac_req,
    swr_xchg_if.sched xchg,
    swr_credit_if.user credit,
    swr_win_if.unit win,
    output logic avg_claim_valid,
    input logic avg_claim_ready,
    input logic [AVG_SLOT_W-1:0] avg_claim_slot,
    output logic avg_free_valid,
    output logic [AVG_SLOT_W-1:0] avg_free_slot,
    output logic sweep_busy
);

  localparam int unsigned SESS_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int unsigned WHEEL_AW = (WHEEL_SLOTS > 1) ? $clog2(WHEEL_SLOTS) : 1;
  localparam int unsigned SWEEP_LEN = (NUM_SESSIONS > WHEEL_SLOTS) ? NUM_SESSIONS : WHEEL_SLOTS;
  localparam int unsigned SWEEP_W = $clog2(SWEEP_LEN + 1);
  localparam int unsigned PENDING_W = 8;
  localparam int unsigned CLOSE_DEPTH = XCHG_SLOTS / 2;
  localparam int unsigned TICK_CNT_W = $bits(cfg.tick_cycles);

  localparam int unsigned ROW_LIMIT_W = 256;

  // Pad the wheel slot to whole 64x20 macros, which also keeps AP-lite's slots out of flops
  localparam int unsigned WHEEL_RAW_W = 2 * SESS_AW + 2;
  localparam int unsigned WHEEL_PAD_W = ((WHEEL_RAW_W + 19) / 20) * 20 - WHEEL_RAW_W;

  typedef logic [SESS_AW-1:0] sess_idx_t;
  typedef logic [WHEEL_AW-1:0] wheel_idx_t;

  typedef struct packed {
    logic      valid;
    sess_idx_t ptr;
  } link_t;

  // Session row: configuration, state, wheel and queue links, follow-up stamps
  typedef struct packed {
    sess_cfg_t  cfg;
    sess_kept_t st;
    tick_t      due;
    link_t      prev;
    link_t      next;
    sess_idx_t  qnext;
    fu_kept_t   fu;
  } row_t;

  // Wheel links of the session being moved
  typedef struct packed {
    tick_t due;
    link_t prev;
    link_t next;
  } links_t;

  // Wheel slot: a list appended at its tail, so a slot keeps start order
  typedef struct packed {
    logic [WHEEL_PAD_W-1:0] spare;
    link_t tail;
    link_t head;
  } wheel_slot_t;

  typedef enum logic [4:0] {
    SQ_SWEEP     = 5'd0,
    SQ_IDLE      = 5'd1,
    SQ_DEC       = 5'd2,
    SQ_UNL_P     = 5'd3,
    SQ_UNL_PW    = 5'd4,
    SQ_UNL_N     = 5'd5,
    SQ_UNL_NW    = 5'd6,
    SQ_UNL_HW    = 5'd7,
    SQ_LNK_H     = 5'd8,
    SQ_LNK_T     = 5'd9,
    SQ_LNK_TW    = 5'd10,
    SQ_LNK_HW    = 5'd11,
    SQ_ENQ       = 5'd12,
    SQ_ENQ_W     = 5'd13,
    SQ_X_WR      = 5'd14,
    SQ_WALK_HD   = 5'd15,
    SQ_WALK_NEXT = 5'd16,
    SQ_COMMIT    = 5'd17
  } seq_e;

  // Sequencer registers
  seq_e seq_q;
  sched_op_e op_q;
  sess_idx_t op_sess_q;
  links_t ax_q;
  wheel_slot_t wh_q;
  wheel_idx_t unl_slot_q;
  link_t walk_next_q;
  logic need_link_q;
  logic need_enq_q;
  logic [SWEEP_W-1:0] sweep_idx_q;

  // Dispatch queue, linked through the session words
  logic q_empty_q;
  sess_idx_t qhead_q;
  sess_idx_t qtail_q;

  // Time
  tick_t now_q;
  logic [TICK_CNT_W-1:0] tick_cnt_q;
  logic [PENDING_W-1:0] pending_q;

  // Queue head
  logic hd_valid;
  logic hd_offered;
  logic commit;
  logic win_on_head;
  logic head_hold_q;
  logic head_drop;
  sess_idx_t hd_sess;
  mac_req_t hd_req;
  tick_t hd_start_q;
  row_t commit_row;
  /* verilator lint_off UNUSEDSIGNAL */  // watched by the bound checker
  logic [MCREDIT_W-1:0] mcred;
  /* verilator lint_on UNUSEDSIGNAL */

  // Host window
  logic win_ack_q;
  logic win_err_q;
  logic win_read_q;
  logic [31:0] win_word_data;
  logic abort_wait_q;
  logic abort_valid_q;
  session_t abort_sess_q;

  // Pulses
  logic avg_free_q;
  logic [AVG_SLOT_W-1:0] avg_free_slot_q;
  logic unres_q;
  logic [COUNT_W-1:0] unres_count_q;

  // RAM ports
  logic row_en, row_we, wheel_en, wheel_we;
  sess_idx_t  row_addr;
  wheel_idx_t wheel_addr;
  row_t row_wdata, row_rd;
  sess_state_t st_rd;
  sess_cfg_t cfg_rd;
  sess_fu_t fu_view;
  wheel_slot_t wheel_wdata, wheel_rd;

  // Queues
  logic disp_out_valid, disp_pop;
  logic close_push;
  session_t close_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the bound checker shows that the close queue never fills
  logic close_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  // Decisions
  seq_e seq_d;
  logic take_out, take_host, take_load, take_walk, commit_read;
  logic dec_unlink, dec_link;
  tick_t dec_link_delta;
  sess_state_t st_new;
  sess_cfg_t cfg_new;
  fu_kept_t fu_new;
  row_t row_new;
  logic dec_push_disp, dec_push_close, dec_out_ready, dec_claim, dec_free;
  logic dec_ack, dec_err, dec_abort, dec_load;
  logic walk_due;
  logic tick;
  wheel_slot_t wh_unl;

  // Host request fields
  session_t win_session;
  logic [WORD_SEL_W-1:0] win_word;
  logic win_sess_ok;
  sess_action_e win_action;
  logic host_blocked;

  logic is_init;

  // One row a session
  if ($bits(row_t) > ROW_LIMIT_W) begin : g_row_check
    $error("session row of %0d bits is wider than %0d", $bits(row_t), ROW_LIMIT_W);
  end

  swr_sched_ram #(
      .DEPTH(NUM_SESSIONS),
      .WIDTH($bits(row_t))
  ) u_row_ram (
      .clk  (clk),
      .en   (row_en),
      .we   (row_we),
      .addr (row_addr),
      .wdata(row_wdata),
      .rdata(row_rd)
  );

  swr_sched_ram #(
      .DEPTH(WHEEL_SLOTS),
      .WIDTH($bits(wheel_slot_t))
  ) u_wheel_ram (
      .clk  (clk),
      .en   (wheel_en),
      .we   (wheel_we),
      .addr (wheel_addr),
      .wdata(wheel_wdata),
      .rdata(wheel_rd)
  );

  // Close queue, one entry per live burst at most
  swr_fifo #(
      .WIDTH(SESSION_W),
      .DEPTH(CLOSE_DEPTH)
  ) u_close_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (close_push),
      .in_ready (close_in_ready),
      .in_data  (session_t'(op_sess_q)),
      .out_valid(xchg.close_valid),
      .out_ready(xchg.close_ready),
      .out_data (close_out),
      /* verilator lint_off PINCONNECTEMPTY */
      .level    ()
      /* verilator lint_on PINCONNECTEMPTY */
  );

  assign xchg.close_session = close_out;

  // Expand the row read
  assign cfg_rd = row_rd.cfg;
  assign st_rd = state_view(row_rd.st, linked_of(row_rd.st.state, row_rd.cfg.burst_duration));
  assign fu_view = fu_view_of(row_rd.fu);

  // Decode the host request
  assign win_session = win.addr[WORD_SEL_W+:SESSION_W];
  assign win_word = win.addr[WORD_SEL_W-1:0];
  assign win_sess_ok = (32'(win_session) < NUM_SESSIONS) &&
      ((win.addr >> (WORD_SEL_W + SESSION_W)) == '0);
  assign win_action = sess_action_e'(win.wdata[1:0]);
  // Hold actions while the head request or a close is pending, so the
  // matcher never sees a close or an open of an older generation after
  // the abort. An action on a head that has reserved nothing waits only
  // until the head is held off reserving.
  assign win_on_head = hd_valid && (hd_sess == sess_idx_t'(win_session));
  assign host_blocked = (win.op == WIN_ACTION) &&
      ((win_on_head && (hd_offered || commit || !head_hold_q)) || xchg.close_valid);

  // Pick the next sequencer operation
  assign disp_out_valid = !q_empty_q;
  assign commit_read = (seq_q == SQ_IDLE) && commit;
  assign take_out = (seq_q == SQ_IDLE) && !commit && xchg.out_valid;
  assign take_host = (seq_q == SQ_IDLE) && !commit && !xchg.out_valid && win.req &&
      !win_ack_q && !abort_wait_q && !host_blocked;
  assign take_load = (seq_q == SQ_IDLE) && !commit && !xchg.out_valid && !take_host &&
      disp_out_valid && !hd_valid && cfg.enable;
  assign take_walk = (seq_q == SQ_IDLE) && !commit && !xchg.out_valid && !take_host &&
      !take_load && (pending_q != '0);

  // Decide one operation on the context just read
  swr_sched_decide #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_decide (
      .active         (seq_q == SQ_DEC),
      .op             (op_q),
      .now            (now_q),
      .st_rd          (st_rd),
      .cfg_rd         (cfg_rd),
      .walk_due       (walk_due),
      .out_gen        (xchg.out_gen),
      .out_kind       (xchg.out_kind),
      .win_op         (win.op),
      .win_word       (win_word),
      .win_sess_ok    (win_sess_ok),
      .win_action     (win_action),
      .win_wdata      (win.wdata),
      .avg_claim_ready(avg_claim_ready),
      .avg_claim_slot (avg_claim_slot),
      .is_init        (is_init),
      .st_new         (st_new),
      .cfg_new        (cfg_new),
      .dec_unlink     (dec_unlink),
      .dec_link       (dec_link),
      .dec_link_delta (dec_link_delta),
      .dec_push_disp  (dec_push_disp),
      .dec_push_close (dec_push_close),
      .dec_out_ready  (dec_out_ready),
      .dec_claim      (dec_claim),
      .dec_free       (dec_free),
      .dec_ack        (dec_ack),
      .dec_err        (dec_err),
      .dec_abort      (dec_abort),
      .dec_load       (dec_load)
  );

  assign walk_due = (row_rd.due == now_q);

  // Follow-up stamps after the decision
  always_comb begin
    fu_new = row_rd.fu;
    if (seq_q == SQ_DEC && op_q == OP_OUT && !is_init && xchg.out_gen == st_rd.gen &&
        xchg.out_kind == OUT_NEXT && st_rd.state == SS_FLIGHT) begin
      fu_new = fu_keep(xchg.out_fu_valid, xchg.out_token, xchg.out_fu_t1, xchg.out_fu_t4);
    end else if (dec_abort) begin
      fu_new = '0;
    end
  end

  // Session row after the decision. A session that changes lists leaves them here, and a
  // new link is completed after the wheel slot's tail is known. Outside a decision this is
  // the row read, which every other write starts from.
  always_comb begin
    row_new = row_rd;
    row_new.cfg = cfg_new;
    row_new.st = state_keep(st_new);
    row_new.fu = fu_new;
    if (dec_unlink || dec_link) begin
      row_new.prev = '0;
      row_new.next = '0;
    end
    if (dec_link) begin
      row_new.due = now_q + dec_link_delta;
    end
    if (head_drop) begin
      row_new.st.queued = 1'b0;
    end
  end

  // Sequencer next state
  always_comb begin
    seq_d = seq_q;
    unique case (seq_q)
      SQ_SWEEP: begin
        if (32'(sweep_idx_q) == SWEEP_LEN - 1) begin
          seq_d = SQ_IDLE;
        end
      end
      SQ_IDLE: begin
        if (commit_read) begin
          seq_d = SQ_COMMIT;
        end else if (take_out || take_host || take_load) begin
          seq_d = SQ_DEC;
        end else if (take_walk) begin
          seq_d = SQ_WALK_HD;
        end
      end
      SQ_DEC: begin
        if (op_q == OP_WALK && !walk_due) begin
          seq_d = row_rd.next.valid ? SQ_DEC : SQ_IDLE;
        end else if (dec_unlink) begin
          seq_d = SQ_UNL_P;
        end else if (dec_link) begin
          seq_d = SQ_LNK_T;
        end else if (dec_push_disp) begin
          seq_d = SQ_ENQ;
        end else begin
          seq_d = (op_q == OP_WALK) ? SQ_WALK_NEXT : SQ_IDLE;
        end
      end
      SQ_UNL_P: seq_d = ax_q.prev.valid ? SQ_UNL_PW : SQ_UNL_N;
      SQ_UNL_PW: seq_d = SQ_UNL_N;
      SQ_UNL_N: seq_d = ax_q.next.valid ? SQ_UNL_NW : SQ_UNL_HW;
      SQ_UNL_NW: seq_d = SQ_UNL_HW;
      SQ_UNL_HW: begin
        if (need_link_q) begin
          seq_d = SQ_LNK_H;
        end else if (need_enq_q) begin
          seq_d = SQ_ENQ;
        end else begin
          seq_d = (op_q == OP_WALK) ? SQ_WALK_NEXT : SQ_IDLE;
        end
      end
      SQ_LNK_H: seq_d = SQ_LNK_T;
      SQ_LNK_T: seq_d = wheel_rd.tail.valid ? SQ_LNK_TW : SQ_LNK_HW;
      SQ_LNK_TW: seq_d = SQ_LNK_HW;
      SQ_LNK_HW: seq_d = SQ_X_WR;
      SQ_ENQ: begin
        if (!q_empty_q) begin
          seq_d = SQ_ENQ_W;
        end else begin
          seq_d = (op_q == OP_WALK) ? SQ_WALK_NEXT : SQ_IDLE;
        end
      end
      SQ_ENQ_W: seq_d = (op_q == OP_WALK) ? SQ_WALK_NEXT : SQ_IDLE;
      SQ_X_WR: seq_d = (op_q == OP_WALK) ? SQ_WALK_NEXT : SQ_IDLE;
      SQ_WALK_HD: seq_d = wheel_rd.head.valid ? SQ_DEC : SQ_IDLE;
      SQ_WALK_NEXT: seq_d = walk_next_q.valid ? SQ_DEC : SQ_IDLE;
      SQ_COMMIT: seq_d = SQ_IDLE;
      default: seq_d = SQ_IDLE;
    endcase
  end

  // Wheel slot with this session taken out of its list
  always_comb begin
    wh_unl = wheel_rd;
    if (!ax_q.prev.valid) begin
      wh_unl.head = ax_q.next;
    end
  end

  // Drive the RAM ports
  always_comb begin
    sess_idx_t read_sess;
    logic read_ctx;
    row_t edit_row;

    row_en = 1'b0;
    row_we = 1'b0;
    row_addr = op_sess_q;
    row_wdata = row_new;
    wheel_en = 1'b0;
    wheel_we = 1'b0;
    wheel_addr = wheel_idx_t'(now_q);
    wheel_wdata = wh_q;
    read_ctx = 1'b0;
    read_sess = op_sess_q;
    edit_row = row_new;

    unique case (seq_q)

      // Clear session rows and wheel slots
      SQ_SWEEP: begin
        row_en = (32'(sweep_idx_q) < NUM_SESSIONS);
        row_we = 1'b1;
        row_addr = sess_idx_t'(sweep_idx_q);
        row_wdata = '0;
        wheel_en = (32'(sweep_idx_q) < WHEEL_SLOTS);
        wheel_we = 1'b1;
        wheel_addr = wheel_idx_t'(sweep_idx_q);
        wheel_wdata = '0;
      end

      // Read the row of the request the MAC took, or start an operation
      SQ_IDLE: begin
        if (commit_read) begin
          read_ctx  = 1'b1;
          read_sess = hd_sess;
        end else if (take_out) begin
          read_ctx  = 1'b1;
          read_sess = sess_idx_t'(xchg.out_session);
        end else if (take_host) begin
          read_ctx  = 1'b1;
          read_sess = sess_idx_t'(win_session);
        end else if (take_load) begin
          read_ctx  = 1'b1;
          read_sess = qhead_q;
        end else if (take_walk) begin
          wheel_en   = 1'b1;
          wheel_addr = wheel_idx_t'(now_q + 1'b1);
        end
      end

      // Write the decided row, and start its list changes
      SQ_DEC: begin
        if (op_q == OP_WALK && !walk_due) begin
          read_ctx  = row_rd.next.valid;
          read_sess = row_rd.next.ptr;
        end else begin
          row_en = !(op_q == OP_HOST && dec_err) && !dec_load;
          row_we = 1'b1;
          if (dec_unlink) begin
            wheel_en   = 1'b1;
            wheel_addr = wheel_idx_t'(row_rd.due);
          end else if (dec_link) begin
            wheel_en   = 1'b1;
            wheel_addr = wheel_idx_t'(now_q + dec_link_delta);
          end
        end
      end

      // Unlink: the previous session skips this one
      SQ_UNL_P: begin
        row_en   = ax_q.prev.valid;
        row_addr = ax_q.prev.ptr;
      end

      SQ_UNL_PW: begin
        edit_row.next = ax_q.next;
        row_en = 1'b1;
        row_we = 1'b1;
        row_addr = ax_q.prev.ptr;
        row_wdata = edit_row;
      end

      // Unlink: the next session points back past this one
      SQ_UNL_N: begin
        row_en   = ax_q.next.valid;
        row_addr = ax_q.next.ptr;
      end

      SQ_UNL_NW: begin
        edit_row.prev = ax_q.prev;
        row_en = 1'b1;
        row_we = 1'b1;
        row_addr = ax_q.next.ptr;
        row_wdata = edit_row;
      end

      SQ_UNL_HW: begin
        wheel_en = 1'b1;
        wheel_we = 1'b1;
        wheel_addr = unl_slot_q;
        wheel_wdata = wh_q;
        if (!ax_q.next.valid) begin
          wheel_wdata.tail = ax_q.prev;
        end
      end

      // Link at the tail of the due slot
      SQ_LNK_H: begin
        wheel_en   = 1'b1;
        wheel_addr = wheel_idx_t'(ax_q.due);
      end

      SQ_LNK_T: begin
        row_en   = wheel_rd.tail.valid;
        row_addr = wheel_rd.tail.ptr;
      end

      SQ_LNK_TW: begin
        edit_row.next = '{valid: 1'b1, ptr: op_sess_q};
        row_en = 1'b1;
        row_we = 1'b1;
        row_addr = wh_q.tail.ptr;
        row_wdata = edit_row;
      end

      // Write the slot, and read this session's row again for its new links
      SQ_LNK_HW: begin
        wheel_en = 1'b1;
        wheel_we = 1'b1;
        wheel_addr = wheel_idx_t'(ax_q.due);
        wheel_wdata.tail = '{valid: 1'b1, ptr: op_sess_q};
        wheel_wdata.head = wh_q.head.valid ? wh_q.head : '{valid: 1'b1, ptr: op_sess_q};
        read_ctx = 1'b1;
      end

      // Append to the dispatch queue
      SQ_ENQ: begin
        row_en   = !q_empty_q;
        row_addr = qtail_q;
      end

      SQ_ENQ_W: begin
        edit_row.qnext = op_sess_q;
        row_en = 1'b1;
        row_we = 1'b1;
        row_addr = qtail_q;
        row_wdata = edit_row;
      end

      SQ_X_WR: begin
        edit_row.due = ax_q.due;
        edit_row.prev = ax_q.prev;
        edit_row.next = ax_q.next;
        row_en = 1'b1;
        row_we = 1'b1;
        row_wdata = edit_row;
      end

      SQ_WALK_HD: begin
        read_ctx  = wheel_rd.head.valid;
        read_sess = wheel_rd.head.ptr;
      end

      SQ_WALK_NEXT: begin
        read_ctx  = walk_next_q.valid;
        read_sess = walk_next_q.ptr;
      end

      // Commit the request
      SQ_COMMIT: begin
        row_en = 1'b1;
        row_we = 1'b1;
        row_addr = hd_sess;
        row_wdata = commit_row;
      end

      default: ;
    endcase

    // Read a whole row
    if (read_ctx) begin
      row_en   = 1'b1;
      row_we   = 1'b0;
      row_addr = read_sess;
    end
  end

  // Sequencer registers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seq_q <= SQ_SWEEP;
      op_q <= OP_OUT;
      op_sess_q <= '0;
      walk_next_q <= '0;
      need_link_q <= 1'b0;
      need_enq_q <= 1'b0;
      sweep_idx_q <= '0;
    end else begin
      seq_q <= seq_d;
      if (seq_q == SQ_SWEEP) begin
        sweep_idx_q <= sweep_idx_q + 1'b1;
      end
      if (take_out) begin
        op_q <= OP_OUT;
        op_sess_q <= sess_idx_t'(xchg.out_session);
      end else if (take_host) begin
        op_q <= OP_HOST;
        op_sess_q <= sess_idx_t'(win_session);
      end else if (take_load) begin
        op_q <= OP_LOAD;
        op_sess_q <= qhead_q;
      end else if (take_walk) begin
        op_q <= OP_WALK;
      end
      if (seq_q == SQ_WALK_HD) begin
        op_sess_q <= wheel_rd.head.ptr;
      end
      if (seq_q == SQ_WALK_NEXT) begin
        op_sess_q <= walk_next_q.ptr;
      end
      if (seq_q == SQ_DEC) begin
        need_link_q <= dec_link;
        need_enq_q  <= dec_push_disp;
        walk_next_q <= row_rd.next;
        if (op_q == OP_WALK && !walk_due) begin
          op_sess_q <= row_rd.next.ptr;
        end
      end
    end
  end

  // Links and wheel slot held through the list changes
  always_ff @(posedge clk) begin
    if (seq_q == SQ_DEC) begin
      ax_q.due   <= row_new.due;
      ax_q.prev  <= row_rd.prev;
      ax_q.next  <= row_rd.next;
      unl_slot_q <= wheel_idx_t'(row_rd.due);
    end
    if (seq_q == SQ_UNL_P) begin
      wh_q <= wh_unl;
    end
    if (seq_q == SQ_UNL_HW) begin
      ax_q.next <= '0;
      ax_q.prev <= '0;
    end
    if (seq_q == SQ_LNK_T) begin
      wh_q <= wheel_rd;
    end
    if (seq_q == SQ_LNK_HW) begin
      ax_q.prev <= wh_q.tail;
      ax_q.next <= '0;
    end

    // Write the wheel's spare columns as zero
    wh_q.spare <= '0;
  end

  // Dispatch queue pointers
  assign disp_pop = (seq_q == SQ_DEC) && (op_q == OP_LOAD);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      q_empty_q <= 1'b1;
      qhead_q   <= '0;
      qtail_q   <= '0;
    end else begin
      if (disp_pop) begin
        qhead_q <= row_rd.qnext;
        if (op_sess_q == qtail_q) begin
          q_empty_q <= 1'b1;
        end
      end
      if (seq_q == SQ_ENQ && q_empty_q) begin
        qhead_q   <= op_sess_q;
        qtail_q   <= op_sess_q;
        q_empty_q <= 1'b0;
      end
      if (seq_q == SQ_ENQ_W) begin
        qtail_q <= op_sess_q;
      end
    end
  end

  // Ticks and the wheel position
  assign tick = (seq_q != SQ_SWEEP) && cfg.enable && (tick_cnt_q + 1'b1 >= cfg.tick_cycles);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      now_q <= '0;
      tick_cnt_q <= '0;
      pending_q <= '0;
    end else begin
      if (seq_q != SQ_SWEEP && cfg.enable) begin
        tick_cnt_q <= tick ? '0 : tick_cnt_q + 1'b1;
      end
      if (take_walk) begin
        now_q <= now_q + 1'b1;
      end
      if (tick && !take_walk && pending_q != '1) begin
        pending_q <= pending_q + 1'b1;
      end else if (!tick && take_walk) begin
        pending_q <= pending_q - 1'b1;
      end
    end
  end

  // Queue and port pulses
  assign close_push = dec_push_close;
  assign xchg.out_ready = dec_out_ready;
  assign avg_claim_valid = dec_claim;

  // Keep the head from reserving while an action on its session waits, and drop its
  // entry when that action aborts the session
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_hold_q <= 1'b0;
    end else begin
      head_hold_q <= win.req && !win_ack_q && win.op == WIN_ACTION && win_on_head;
    end
  end

  assign head_drop = dec_abort && head_hold_q;

  // Queue head: credits, the request and the exchange it opens
  swr_sched_head u_head (
      .clk              (clk),
      .rst_n            (rst_n),
      .load             (dec_load),
      .load_session     (session_t'(op_sess_q)),
      .st_rd            (st_rd),
      .cfg_rd           (cfg_rd),
      .fu_view          (fu_view),
      .is_init          (is_init),
      .commit_done      (seq_q == SQ_COMMIT),
      .hold             (head_hold_q),
      .drop             (head_drop),
      .busy             (hd_valid),
      .offered          (hd_offered),
      .commit           (commit),
      .mcred            (mcred),
      .slot_credit_valid(xchg.credit_valid),
      .slot_credit_count(xchg.credit_count),
      .space            (credit.space),
      .reserve_valid    (credit.reserve_valid),
      .reserve_count    (credit.reserve_count),
      .req_valid        (mac_req.valid),
      .req_ready        (mac_req.ready),
      .req_data         (hd_req),
      .open_valid       (xchg.open_valid),
      .open_gen         (xchg.open_gen),
      .open_retry       (xchg.open_retry),
      .open_retries_left(xchg.open_retries_left),
      .open_burst_seq   (xchg.open_burst_seq),
      .open_exchanges   (xchg.open_exchanges),
      .open_avg_slot    (xchg.open_avg_slot)
  );

  assign mac_req.data = hd_req;
  assign hd_sess = sess_idx_t'(hd_req.session);
  assign xchg.open_session = hd_req.session;
  assign xchg.open_token = hd_req.token;
  assign xchg.open_role = hd_req.role;
  assign credit.unreserve_valid = unres_q;
  assign credit.unreserve_count = unres_count_q;

  // Commit the request into the row read again. Nothing else writes a loaded session's
  // row, so only the burst start needs keeping from the load.
  always_ff @(posedge clk) begin
    if (dec_load) begin
      hd_start_q <= (st_rd.count == '0 && !st_rd.retry) ? now_q : st_rd.burst_start;
    end
  end

  always_comb begin
    commit_row = row_new;
    commit_row.st.state = SS_FLIGHT;
    commit_row.st.queued = 1'b0;
    commit_row.st.retry = 1'b0;
    commit_row.st.token = hd_req.token;
    commit_row.st.burst_seq = xchg.open_burst_seq;
    commit_row.st.burst_start = hd_start_q;
  end

  // Host window answers
  assign win.ack   = win_ack_q;
  assign win.err   = win_err_q;
  assign win.rdata = win_read_q ? win_word_data : '0;

  // Read the window word from the RAM outputs, which hold the session until the next read
  always_comb begin
    unique case (win_word)
      3'd0: win_word_data = cfg_rd[31:0];
      3'd1: win_word_data = cfg_rd[63:32];
      3'd2: win_word_data = st_rd[31:0];
      3'd3: win_word_data = st_rd[63:32];
      3'd4: win_word_data = fu_view[31:0];
      3'd5: win_word_data = fu_view[63:32];
      3'd6: win_word_data = fu_view[95:64];
      default: win_word_data = fu_view[127:96];
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_ack_q <= 1'b0;
      win_err_q <= 1'b0;
      win_read_q <= 1'b0;
      abort_wait_q <= 1'b0;
      abort_valid_q <= 1'b0;
      abort_sess_q <= '0;
    end else begin
      win_ack_q  <= 1'b0;
      win_err_q  <= 1'b0;
      win_read_q <= 1'b0;
      if (dec_ack) begin
        win_ack_q  <= 1'b1;
        win_err_q  <= dec_err;
        win_read_q <= !dec_err && win.op == WIN_READ;
      end
      if (dec_abort) begin
        abort_wait_q  <= 1'b1;
        abort_valid_q <= 1'b1;
        abort_sess_q  <= session_t'(op_sess_q);
      end
      if (abort_valid_q && xchg.abort_ready) begin
        abort_valid_q <= 1'b0;
        abort_wait_q <= 1'b0;
        win_ack_q <= 1'b1;
      end
    end
  end

  assign xchg.abort_valid   = abort_valid_q;
  assign xchg.abort_session = abort_sess_q;

  // Averaging slot returns, and the records a burst ending in the matcher leaves unused
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      avg_free_q <= 1'b0;
      avg_free_slot_q <= '0;
      unres_q <= 1'b0;
      unres_count_q <= '0;
    end else begin
      avg_free_q <= dec_free;
      if (dec_free) begin
        avg_free_slot_q <= st_rd.avg_slot;
      end
      unres_q <= xchg.credit_valid && xchg.credit_records != '0;
      if (xchg.credit_valid) begin
        unres_count_q <= xchg.credit_records;
      end
    end
  end

  assign avg_free_valid = avg_free_q;
  assign avg_free_slot = avg_free_slot_q;
  assign sweep_busy = (seq_q == SQ_SWEEP);

endmodule
