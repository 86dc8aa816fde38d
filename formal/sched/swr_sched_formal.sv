// Scheduler proof harness

module swr_sched_formal
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_sched_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 4,
    parameter int unsigned WHEEL_SLOTS  = 8,
    parameter int unsigned TICK_CYCLES  = 3,
    parameter bit          INITIATOR    = 1'b1,
    parameter bit          SHORT_CONFIG = 1'b0,
    parameter bit          SHORT_ROLE   = 1'b0,
    parameter bit          DEEP_COVER   = 1'b1,
    parameter bit          GUIDE        = 1'b0
) (
    input logic clk,
    input logic rst_n,
    input logic req_ready,
    input logic out_valid,
    input session_t out_session,
    input gen_t out_gen,
    input logic [1:0] out_kind,
    input logic abort_ready,
    input logic close_ready,
    input logic win_req,
    input logic [1:0] win_op,
    input logic [15:0] win_addr,
    input logic [31:0] win_wdata,
    input logic credit_valid,
    input logic [1:0] credit_count,
    input logic [5:0] credit_records,
    input logic [11:0] space,
    input logic [19:0] tick_cycles,
    input logic avg_claim_ready,
    input logic [2:0] avg_claim_slot
);

  localparam int unsigned DISPATCH_BOUND = 12 * NUM_SESSIONS + 8;
  localparam int unsigned WAIT_W = $clog2(DISPATCH_BOUND + 2);
  localparam int unsigned SESS_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;

  xchg_cfg_t cfg;
  logic [19:0] tick_cycles_q;
  logic mac_fire;
  logic [NUM_SESSIONS-1:0] outstanding;
  logic [NUM_SESSIONS-1:0] retry_wait;
  logic [NUM_SESSIONS-1:0] live_seen;
  logic [NUM_SESSIONS-1:0] close_taken;
  logic [NUM_SESSIONS-1:0] issued_init;
  gen_t [NUM_SESSIONS-1:0] issued_gen;
  logic out_take;
  logic out_init;
  logic [WAIT_W-1:0] wait_q = '0;
  logic [3:0] cycle_q = '0;
  logic prev_out_hold;
  session_t prev_out_session;
  gen_t prev_out_gen;
  logic [1:0] prev_out_kind;
  logic prev_win_hold;
  logic [1:0] prev_win_op;
  logic [15:0] prev_win_addr;
  logic [31:0] prev_win_wdata;
  logic out_legal;
  logic [NUM_SESSIONS-1:0][1:0] issues_q;

  swr_vr_if #(
      .T(mac_req_t)
  ) mac_req (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_xchg_if xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_credit_if credit (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if win (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Tick length taken in reset and kept, so a TICK_CYCLES of 0 proves every length
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tick_cycles_q <= tick_cycles;
    end
  end

  always_comb begin
    cfg = '0;
    cfg.enable = 1'b1;
    cfg.tick_cycles = (TICK_CYCLES == 0) ? tick_cycles_q : 20'(TICK_CYCLES);
  end

  assign credit.space = space;
  assign mac_req.ready = req_ready;
  assign xchg.out_valid = out_valid;
  assign xchg.out_session = out_session;
  assign xchg.out_gen = out_gen;
  assign xchg.out_kind = outcome_e'(out_kind);

  // Tie off the token and stamps, which are only stored and sent on
  assign xchg.out_token = '0;
  assign xchg.out_fu_valid = 1'b0;
  assign xchg.out_fu_t1 = '0;
  assign xchg.out_fu_t4 = '0;
  assign xchg.close_ready = close_ready;
  assign xchg.abort_ready = abort_ready;
  assign xchg.credit_valid = credit_valid;
  assign xchg.credit_count = credit_count;
  assign xchg.credit_records = credit_records;
  assign win.req = win_req;
  assign win.op = win_op_e'(win_op);
  assign win.addr = win_addr;
  assign win.wdata = win_wdata;

  swr_sched #(
      .NUM_SESSIONS (NUM_SESSIONS),
      .WHEEL_SLOTS  (WHEEL_SLOTS),
      .HAS_INITIATOR(INITIATOR)
  ) u_sched (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .mac_req        (mac_req.src),
      .xchg           (xchg.sched),
      .credit         (credit.user),
      .win            (win.unit),
      .avg_claim_valid(),
      .avg_claim_ready(avg_claim_ready),
      .avg_claim_slot (avg_claim_slot),
      .avg_free_valid (),
      .avg_free_slot  (),
      .sweep_busy     ()
  );

  assign mac_fire = mac_req.valid && mac_req.ready;

  assign out_take = out_valid && xchg.out_ready;
  assign out_init = issued_init[SESS_AW'(out_session)];

  // Track requests and bursts in flight, re-sends awaited, and each initiator burst's
  // first local outcome and close
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
      retry_wait  <= '0;
      live_seen   <= '0;
      close_taken <= '0;
    end else begin
      if (out_take && out_kind == 2'(OUT_NEXT) && !out_init) begin
        outstanding[out_session] <= 1'b0;
      end
      if (out_take && out_kind == 2'(OUT_NEXT) && out_init) begin
        live_seen[out_session] <= 1'b1;
      end
      if (out_take && out_kind == 2'(OUT_BURST_END)) begin
        outstanding[out_session] <= 1'b0;
        live_seen[out_session]   <= 1'b0;
        close_taken[out_session] <= 1'b0;
      end
      if (out_take && out_kind == 2'(OUT_RETRY)) begin
        retry_wait[out_session] <= 1'b1;
      end
      if (xchg.close_valid && close_ready && 32'(xchg.close_session) < NUM_SESSIONS) begin
        close_taken[SESS_AW'(xchg.close_session)] <= 1'b1;
      end
      if (xchg.abort_valid && abort_ready) begin
        outstanding[xchg.abort_session] <= 1'b0;
        retry_wait[xchg.abort_session]  <= 1'b0;
        live_seen[xchg.abort_session]   <= 1'b0;
        close_taken[xchg.abort_session] <= 1'b0;
      end
      if (mac_fire) begin
        outstanding[mac_req.data.session] <= 1'b1;
        retry_wait[mac_req.data.session]  <= 1'b0;
        live_seen[mac_req.data.session]   <= 1'b0;
        close_taken[mac_req.data.session] <= 1'b0;
        issued_init[mac_req.data.session] <= mac_req.data.role == ROLE_INITIATOR;
        issued_gen[mac_req.data.session]  <= xchg.open_gen;
      end
    end
  end

  // Count cycles in which the dispatch queue could move but does not
  always_ff @(posedge clk) begin
    if (!rst_n || !u_sched.disp_out_valid || u_sched.disp_pop || mac_fire || out_valid ||
        win_req || !req_ready || u_sched.mcred < 2 || space < 12'd33) begin
      wait_q <= '0;
    end else if (wait_q != '1) begin
      wait_q <= wait_q + 1'b1;
    end
  end

  // Count each session's requests for the cover points
  always_ff @(posedge clk) begin
    for (int s = 0; s < NUM_SESSIONS; s++) begin
      if (!rst_n) begin
        issues_q[s] <= '0;
      end else if (mac_fire && 32'(mac_req.data.session) == s && issues_q[s] != '1) begin
        issues_q[s] <= issues_q[s] + 1'b1;
      end
    end
  end

  // Remember held requests
  always_ff @(posedge clk) begin
    if (cycle_q != '1) begin
      cycle_q <= cycle_q + 1'b1;
    end
    prev_out_hold <= out_valid && !xchg.out_ready;
    prev_out_session <= out_session;
    prev_out_gen <= out_gen;
    prev_out_kind <= out_kind;
    prev_win_hold <= win_req && !win.ack;
    prev_win_op <= win_op;
    prev_win_addr <= win_addr;
    prev_win_wdata <= win_wdata;
  end

  // The matcher answers only exchanges and bursts in flight, with their generation. A
  // responder exchange ends with OUT_NEXT or OUT_RETRY. A burst request is re-sent only
  // before its burst is live, and a burst gives any number of local outcomes and then
  // OUT_BURST_END, with or without a close before it.
  assign out_legal = (32'(out_session) < NUM_SESSIONS) && outstanding[out_session] &&
      !retry_wait[out_session] && out_gen == issued_gen[out_session] &&
      (out_kind == 2'(OUT_NEXT) ||
       (out_kind == 2'(OUT_RETRY) && !live_seen[out_session]) ||
       (out_kind == 2'(OUT_BURST_END) && out_init));

  // Reset in the first cycle only, as the reset block releases it once
  a_reset_first :
  assume property (@(posedge clk) rst_n == (cycle_q != '0));

  // The matcher answers only an exchange it holds, with that exchange's generation, and
  // waits for the re-send after OUT_RETRY before it answers again
  a_out_legal :
  assume property (@(posedge clk) !out_valid || out_legal);

  // Outcomes and window requests are valid/ready transfers, held until taken
  a_out_held :
  assume property (@(posedge clk) !prev_out_hold || (out_valid && out_session == prev_out_session &&
                                                      out_gen == prev_out_gen &&
                                                      out_kind == prev_out_kind));

  a_win_held :
  assume property (@(posedge clk) !prev_win_hold || (win_req && win_op == prev_win_op &&
                                                      win_addr == prev_win_addr &&
                                                      win_wdata == prev_win_wdata));

  // The matcher pulses abort_ready only to take a pending abort
  a_abort_pulse :
  assume property (@(posedge clk) !abort_ready || xchg.abort_valid);

  // The matcher gives back only slots it holds, so the count never passes its 16 slots
  a_credit_held :
  assume property (@(posedge clk) !credit_valid ||
                   32'(u_sched.mcred) + 32'(credit_count) <= XCHG_SLOTS);

  // Keep exchanges per burst in their specified range of 32 or less, so that an initiator
  // burst never reserves more than the 33 records of the bound's condition
  a_exchanges_range :
  assume property (@(posedge clk) !win_req || win_op != 2'(WIN_WRITE) || win_addr[2:0] != 3'd1 ||
                   win_wdata[13:8] <= 6'd32);

  // Short periods and bursts, when asked for, to reach later requests sooner in the
  // cover tasks. The initiator role also takes a burst duration of up to 3 ticks.
  a_short_config :
  assume property (@(posedge clk) !SHORT_CONFIG || !win_req || win_op != 2'(WIN_WRITE) ||
                   (win_addr[2:0] == 3'd0 && win_wdata[31:29] == '0 && win_wdata[15:2] == '0 &&
                    win_wdata[27:16] <= (SHORT_ROLE ? 12'd3 : 12'd0)) ||
                   (win_addr[2:0] == 3'd1 && win_wdata[31:10] == (SHORT_ROLE ? 22'h30 : 22'h20) &&
                    win_wdata[7:1] == '0));

  a_short_session :
  assume property (@(posedge clk) !SHORT_CONFIG || !win_req || 32'(win_addr >> 3) < NUM_SESSIONS);

  // Narrow the search for cover traces only: the MAC is always ready, no credits come back,
  // result space is free and the host only configures and starts sessions. Every trace
  // found is also a trace of the full setting.
  a_guide :
  assume property (@(posedge clk) !GUIDE || (req_ready && !credit_valid && space == '1 &&
                                             (!win_req || win_op == 2'(WIN_WRITE) ||
                                              (win_op == 2'(WIN_ACTION) &&
                                               win_wdata[1:0] == 2'(ACT_START)))));

  // Views of the tables and the sequencer for the induction lemmas. The sequencer states
  // are numbered as in the scheduler.
  localparam logic [4:0] SEQ_SWEEP = 5'd0;
  localparam logic [4:0] SEQ_IDLE = 5'd1;
  localparam logic [4:0] SEQ_DEC = 5'd2;
  localparam logic [4:0] SEQ_UNL_P = 5'd3;
  localparam logic [4:0] SEQ_UNL_PW = 5'd4;
  localparam logic [4:0] SEQ_UNL_N = 5'd5;
  localparam logic [4:0] SEQ_UNL_NW = 5'd6;
  localparam logic [4:0] SEQ_UNL_HW = 5'd7;
  localparam logic [4:0] SEQ_LNK_H = 5'd8;
  localparam logic [4:0] SEQ_LNK_T = 5'd9;
  localparam logic [4:0] SEQ_LNK_TW = 5'd10;
  localparam logic [4:0] SEQ_LNK_HW = 5'd11;
  localparam logic [4:0] SEQ_ENQ = 5'd12;
  localparam logic [4:0] SEQ_ENQ_W = 5'd13;
  localparam logic [4:0] SEQ_X_WR = 5'd14;
  localparam logic [4:0] SEQ_WALK_HD = 5'd15;
  localparam logic [4:0] SEQ_WALK_NEXT = 5'd16;
  localparam logic [4:0] SEQ_COMMIT = 5'd17;

  typedef struct packed {
    logic valid;
    logic [SESS_AW-1:0] ptr;
  } link_t;

  typedef struct packed {
    sess_cfg_t cfg;
    sess_kept_t st;
    tick_t due;
    link_t prev;
    link_t next;
    logic [SESS_AW-1:0] qnext;
    fu_kept_t fu;
  } row_view_t;

  typedef struct packed {
    link_t tail;
    link_t head;
  } slot_view_t;

  localparam int unsigned SLOT_VIEW_W = $bits(slot_view_t);

  row_view_t row_mem[NUM_SESSIONS];
  slot_view_t wheel_mem[WHEEL_SLOTS];
  link_t [NUM_SESSIONS-1:0] next_of;
  logic [NUM_SESSIONS-1:0] linked;
  sess_state_t eff_st[NUM_SESSIONS];
  logic [4:0] seq;
  logic list_op;
  logic sweep;
  logic checked;
  logic hd_valid;
  logic [SESS_AW-1:0] hd_sess;

  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_row_view
    assign row_mem[s] = row_view_t'(u_sched.u_row_ram.g_one_port.u_ram.g_flops.mem[s]);
    assign next_of[s] = row_mem[s].next;
    assign linked[s]  = linked_of(row_mem[s].st.state, row_mem[s].cfg.burst_duration);
  end

  for (genvar w = 0; w < WHEEL_SLOTS; w++) begin : g_wheel_view
    assign wheel_mem[w] =
        slot_view_t'(u_sched.u_wheel_ram.g_one_port.u_ram.g_flops.mem[w][SLOT_VIEW_W-1:0]);
  end

  assign seq = 5'(u_sched.seq_q);
  assign list_op = seq >= SEQ_UNL_P && seq <= SEQ_X_WR;
  assign hd_valid = u_sched.u_head.valid_q;
  assign hd_sess = SESS_AW'(u_sched.u_head.req_q.session);

  // A session's state as the table holds it, which a decision writes at once
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_eff_st
    assign eff_st[s] = state_view(row_mem[s].st, linked[s]);
  end

  assign sweep   = seq == SEQ_SWEEP;
  assign checked = rst_n && !sweep;

  // Words behind the sweep are cleared, and nothing is in flight during it
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_sweep_lemma
    l_sweep_cleared :
    assert property (@(posedge clk) !rst_n || !sweep || 32'(u_sched.sweep_idx_q) <= s ||
                     row_mem[s] == '0);
  end

  for (genvar w = 0; w < WHEEL_SLOTS; w++) begin : g_sweep_wheel_lemma
    l_sweep_wheel_cleared :
    assert property (@(posedge clk) !rst_n || !sweep || 32'(u_sched.sweep_idx_q) <= w ||
                     wheel_mem[w] == '0);
  end

  l_sweep_quiet :
  assert property (@(posedge clk) !rst_n || !sweep ||
                   (outstanding == '0 && retry_wait == '0 && live_seen == '0 && !hd_valid &&
                    !u_sched.abort_valid_q &&
                    u_sched.q_empty_q && wait_q == '0));

  // Head and abort registers
  l_head_session :
  assert property (@(posedge clk) !rst_n || !hd_valid ||
                   32'(u_sched.u_head.req_q.session) < NUM_SESSIONS);

  l_head_phase :
  assert property (@(posedge clk) !rst_n ||
                   ((!u_sched.u_head.offered_q || (hd_valid && !u_sched.u_head.commit_q)) &&
                    (!u_sched.u_head.commit_q || hd_valid)));

  l_abort_session :
  assert property (@(posedge clk) !rst_n || !u_sched.abort_valid_q ||
                   32'(u_sched.abort_sess_q) < NUM_SESSIONS);

  l_abort_wait :
  assert property (@(posedge clk) !rst_n || u_sched.abort_wait_q == u_sched.abort_valid_q);

  // Each session's state agrees with the exchanges and bursts the harness saw go out
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_sess_lemma
    logic aborting;
    logic held;
    logic row_init;
    logic burst_state;
    sess_state_t st;

    assign aborting = u_sched.abort_valid_q && 32'(u_sched.abort_sess_q) == s;
    assign held = hd_valid && 32'(hd_sess) == s;
    assign st = eff_st[s];
    assign row_init = INITIATOR && row_mem[s].cfg.role == ROLE_INITIATOR;
    assign burst_state = st.state == SS_LIVE || st.state == SS_CLOSE;

    l_retry_outstanding :
    assert property (@(posedge clk) !checked || !retry_wait[s] || outstanding[s]);

    l_live_seen :
    assert property (@(posedge clk) !checked || !live_seen[s] ||
                     (outstanding[s] && !retry_wait[s] && issued_init[s]));

    l_role :
    assert property (@(posedge clk) !checked || !outstanding[s] || issued_init[s] == row_init);

    l_exchanges :
    assert property (@(posedge clk) !checked || row_mem[s].cfg.exchanges <= 6'd32);

    l_aborting :
    assert property (@(posedge clk) !checked || !aborting ||
                     ((st.state == SS_FREE || st.state == SS_IDLE) && !st.retry && !held &&
                      (!outstanding[s] || st.gen == gen_t'(issued_gen[s] + 1'b1))));

    l_idle :
    assert property (@(posedge clk) !checked || aborting || outstanding[s] ||
                     (!st.retry && (st.state == SS_FREE || st.state == SS_IDLE ||
                                    st.state == SS_WAIT || st.state == SS_QUEUED)));

    l_resend :
    assert property (@(posedge clk) !checked || aborting || !outstanding[s] || !retry_wait[s] ||
                     (st.retry && st.gen == issued_gen[s] &&
                      (st.state == SS_WAIT || st.state == SS_QUEUED)));

    l_flight :
    assert property (@(posedge clk) !checked || aborting || !outstanding[s] || retry_wait[s] ||
                     (st.gen == issued_gen[s] &&
                      (st.state == SS_QUEUED ? (held && u_sched.u_head.commit_q && !live_seen[s]) :
                       (!st.retry && !held &&
                        (live_seen[s] ? burst_state : st.state == SS_FLIGHT)))));

    l_held :
    assert property (@(posedge clk) !checked || !held ||
                     (st.state == SS_QUEUED && st.gen == u_sched.u_head.gen_q &&
                      st.retry == u_sched.u_head.retry_q &&
                      (u_sched.u_head.req_q.role == ROLE_INITIATOR) == row_init &&
                      u_sched.u_head.need_slots_q ==
                      (st.retry ? 2'd0 : (row_init ? 2'd2 : 2'd1)) &&
                      u_sched.u_head.need_space_q ==
                      (st.retry ? 6'd0 : (row_init ? row_mem[s].cfg.exchanges + 1'b1 : 6'd1)) &&
                      (u_sched.u_head.commit_q ? (outstanding[s] && !retry_wait[s]) :
                       (u_sched.u_head.retry_q ? (outstanding[s] && retry_wait[s]) :
                        !outstanding[s]))));
  end

  // Lists and the walk, for the dispatch bound
  localparam int unsigned WHEEL_AW = (WHEEL_SLOTS > 1) ? $clog2(WHEEL_SLOTS) : 1;
  localparam int unsigned LEN_W = $clog2(NUM_SESSIONS + 2);
  localparam int unsigned COST_W = $clog2(DISPATCH_BOUND + 64);

  typedef logic [LEN_W-1:0] len_t;
  typedef logic [COST_W-1:0] cost_t;

  logic checkpoint;
  logic walking;
  logic [WHEEL_AW-1:0] now_slot;
  len_t len_wheel_rd;
  len_t len_walk_next;
  len_t len_op_sess;
  cost_t list_left;
  cost_t after_idle;
  cost_t to_pop;

  // Sessions on the chain from a link, or NUM_SESSIONS + 1 if it does not end within as
  // many links
  function automatic len_t chain_len(link_t start, link_t [NUM_SESSIONS-1:0] nexts);
    link_t cur = start;
    len_t  len = '0;
    for (int step = 0; step < NUM_SESSIONS; step++) begin
      if (cur.valid) begin
        len = len + 1'b1;
        cur = nexts[cur.ptr];
      end
    end
    return cur.valid ? len_t'(NUM_SESSIONS + 1) : len;
  endfunction

  // Cycles of the walk for the sessions on a chain, 12 each
  function automatic cost_t walk_cost(len_t len);
    return (cost_t'(len) << 3) + (cost_t'(len) << 2);
  endfunction

  assign checkpoint = !sweep && !list_op;
  assign walking = u_sched.op_q == OP_WALK;
  assign now_slot = WHEEL_AW'(u_sched.now_q);
  assign len_wheel_rd = chain_len(u_sched.wheel_rd.head, next_of);
  assign len_walk_next = chain_len(u_sched.walk_next_q, next_of);
  assign len_op_sess = chain_len('{valid: 1'b1, ptr: u_sched.op_sess_q}, next_of);

  // Cycles until the sequencer is idle again, and from then until the queue head is read
  always_comb begin
    case (seq)
      SEQ_UNL_P: list_left = 10;
      SEQ_UNL_PW: list_left = 9;
      SEQ_UNL_N: list_left = 8;
      SEQ_UNL_NW: list_left = 7;
      SEQ_UNL_HW: list_left = 6;
      SEQ_LNK_H: list_left = 5;
      SEQ_LNK_T: list_left = 4;
      SEQ_LNK_TW: list_left = 3;
      SEQ_LNK_HW: list_left = 2;
      SEQ_ENQ: list_left = 3;
      SEQ_ENQ_W: list_left = 2;
      default: list_left = 1;
    endcase
    after_idle = (u_sched.u_head.commit_q && seq != SEQ_COMMIT) ? 3 : 1;
    case (seq)
      SEQ_IDLE: to_pop = after_idle;
      SEQ_DEC: begin
        if (u_sched.op_q == OP_LOAD) begin
          to_pop = 0;
        end else if (walking) begin
          to_pop = walk_cost(len_op_sess) + after_idle;
        end else begin
          to_pop = 11 + after_idle;
        end
      end
      SEQ_WALK_HD: to_pop = 1 + walk_cost(len_wheel_rd) + after_idle;
      SEQ_WALK_NEXT: to_pop = 1 + walk_cost(len_walk_next) + after_idle;
      SEQ_COMMIT: to_pop = 2;
      default: begin
        to_pop = list_left + after_idle;
        if (walking) begin
          to_pop += 1 + walk_cost(len_walk_next);
        end
      end
    endcase
  end

  // A session is on the wheel exactly while it waits or its initiator burst is live with a
  // duration
  for (genvar s = 0; s < NUM_SESSIONS; s++) begin : g_list_lemma
    row_view_t c;
    logic [WHEEL_AW-1:0] slot;
    link_t self_link;

    assign c = row_mem[s];
    assign self_link = '{valid: 1'b1, ptr: SESS_AW'(s)};
    assign slot = WHEEL_AW'(c.due);

    l_linked_states :
    assert property (@(posedge clk) !rst_n || !checkpoint || !linked[s] ||
                     c.st.state == SS_WAIT || (INITIATOR && c.st.state == SS_LIVE &&
                                               c.cfg.role == ROLE_INITIATOR));

    l_prev :
    assert property (@(posedge clk) !rst_n || !checkpoint || !linked[s] ||
                     (c.prev.valid ?
                      (linked[c.prev.ptr] && row_mem[c.prev.ptr].next == self_link &&
                       WHEEL_AW'(row_mem[c.prev.ptr].due) == slot) :
                      wheel_mem[slot].head == self_link));

    l_next :
    assert property (@(posedge clk) !rst_n || !checkpoint || !linked[s] ||
                     (c.next.valid ?
                      (linked[c.next.ptr] && row_mem[c.next.ptr].prev == self_link &&
                       WHEEL_AW'(row_mem[c.next.ptr].due) == slot) :
                      wheel_mem[slot].tail == self_link));
  end

  // Each wheel slot holds a list that ends
  for (genvar w = 0; w < WHEEL_SLOTS; w++) begin : g_slot_lemma
    slot_view_t ws;
    len_t len;

    assign ws  = wheel_mem[w];
    assign len = chain_len(ws.head, next_of);

    l_slot_ends :
    assert property (@(posedge clk) !rst_n || !checkpoint ||
                     (ws.head.valid == ws.tail.valid &&
                      32'(len) <= NUM_SESSIONS));

    l_slot_head :
    assert property (@(posedge clk) !rst_n || !checkpoint || !ws.head.valid ||
                     (linked[ws.head.ptr] && !row_mem[ws.head.ptr].prev.valid &&
                      32'(WHEEL_AW'(row_mem[ws.head.ptr].due)) == w));

    l_slot_tail :
    assert property (@(posedge clk) !rst_n || !checkpoint || !ws.tail.valid ||
                     (linked[ws.tail.ptr] && !row_mem[ws.tail.ptr].next.valid &&
                      32'(WHEEL_AW'(row_mem[ws.tail.ptr].due)) == w));
  end

  // The walk stays on the list of the slot it walks
  l_walk_session :
  assert property (@(posedge clk) !rst_n || sweep || !(seq == SEQ_DEC && walking) ||
                   (linked[u_sched.op_sess_q] &&
                    WHEEL_AW'(row_mem[u_sched.op_sess_q].due) == now_slot &&
                    32'(len_op_sess) <= NUM_SESSIONS));

  l_walk_next :
  assert property (@(posedge clk) !rst_n || sweep || !walking || !u_sched.walk_next_q.valid ||
                   !(list_op || seq == SEQ_WALK_NEXT) ||
                   (linked[u_sched.walk_next_q.ptr] &&
                    WHEEL_AW'(row_mem[u_sched.walk_next_q.ptr].due) == now_slot &&
                    32'(len_walk_next) <= NUM_SESSIONS));

  // While a loaded request waits to be taken, the count stays at 2 or less, because the
  // request never needs more credits than the bound's condition leaves free
  l_offer_wait :
  assert property (@(posedge clk) !rst_n || sweep || !hd_valid || u_sched.u_head.commit_q ||
                   (32'(wait_q) <= 2 && u_sched.u_head.need_slots_q <= 2'd2 &&
                    u_sched.u_head.need_space_q <= 6'd33));

  // The count plus the cycles left until the queue head is read stays below the bound
  l_wait_left :
  assert property (@(posedge clk) !rst_n || sweep || 32'(wait_q) + 32'(to_pop) < DISPATCH_BOUND);

  // Never issue a session twice
  p_no_double_issue :
  assert property (@(posedge clk) !(rst_n && mac_fire && !xchg.open_retry &&
                                     outstanding[mac_req.data.session]));

  // A re-send goes only to a session in flight
  p_retry_in_flight :
  assert property (@(posedge clk) !(rst_n && mac_fire && xchg.open_retry &&
                                     !outstanding[mac_req.data.session]));

  // The dispatch queue moves within the bound
  p_dispatch_bound :
  assert property (@(posedge clk) !rst_n || 32'(wait_q) < DISPATCH_BOUND);

  // Requests, re-sends and a session's second request
  if (!SHORT_CONFIG || !SHORT_ROLE) begin : g_responder_cover
    c_issue :
    cover property (@(posedge clk) rst_n && mac_fire);

    c_resend :
    cover property (@(posedge clk) rst_n && mac_fire && xchg.open_retry);

    c_second_issue :
    cover property (@(posedge clk) rst_n && mac_fire && !xchg.open_retry &&
                     issues_q[SESS_AW'(mac_req.data.session)] == 2'd1);
  end

  // Initiator bursts from the claim to the burst end
  if (INITIATOR && (!SHORT_CONFIG || SHORT_ROLE)) begin : g_initiator_cover
    c_claim_refused :
    cover property (@(posedge clk) rst_n && u_sched.dec_claim && !avg_claim_ready);

    c_burst_request :
    cover property (@(posedge clk) rst_n && mac_fire && !xchg.open_retry &&
                     mac_req.data.role == ROLE_INITIATOR);

    c_second_exchange :
    cover property (@(posedge clk) rst_n && out_take && out_kind == 2'(OUT_NEXT) && out_init &&
                     live_seen[SESS_AW'(out_session)] && u_sched.st_rd.state == SS_LIVE);

    c_close :
    cover property (@(posedge clk) rst_n && xchg.close_valid && close_ready);

    // The walk closes a burst once its duration has passed, about 8 steps after the
    // other points, so a cover task can leave it out to finish sooner
    if (DEEP_COVER) begin : g_duration
      c_duration_close :
      cover property (@(posedge clk) rst_n && seq == SEQ_DEC && walking && u_sched.walk_due &&
                       u_sched.st_rd.state == SS_LIVE);
    end

    c_burst_end :
    cover property (@(posedge clk) rst_n && out_take && out_kind == 2'(OUT_BURST_END) &&
                     close_taken[SESS_AW'(out_session)]);
  end

endmodule
