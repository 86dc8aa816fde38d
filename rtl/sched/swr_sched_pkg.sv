// Scheduler context layouts

package swr_sched_pkg;

  import swr_pkg::*;

  localparam int unsigned TICK_W = 16;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned RETRY_W = 4;
  localparam int unsigned AVG_SLOT_W = 3;
  localparam int unsigned SEQ_W = 16;
  localparam int unsigned WORD_SEL_W = 3;
  localparam int unsigned MCREDIT_W = $clog2(XCHG_SLOTS + 1);
  localparam int unsigned FU_DELTA_W = 32;

  typedef logic [TICK_W-1:0] tick_t;

  typedef enum logic [2:0] {
    SS_FREE   = 3'd0,
    SS_IDLE   = 3'd1,
    SS_WAIT   = 3'd2,
    SS_QUEUED = 3'd3,
    SS_FLIGHT = 3'd4,
    SS_LIVE   = 3'd5,
    SS_CLOSE  = 3'd6
  } sess_state_e;

  // Sequencer operations
  typedef enum logic [1:0] {
    OP_OUT  = 2'd0,
    OP_HOST = 2'd1,
    OP_LOAD = 2'd2,
    OP_WALK = 2'd3
  } sched_op_e;

  // Window actions
  typedef enum logic [1:0] {
    ACT_NONE   = 2'd0,
    ACT_START  = 2'd1,
    ACT_ABORT  = 2'd2,
    ACT_DELETE = 2'd3
  } sess_action_e;

  // Configuration, window words 1 (high half) and 0
  typedef struct packed {
    logic [MAC_FMT_W-1:0] format;
    logic [7:0]           num_bursts;
    logic                 asap;
    role_e                role;
    logic [COUNT_W-1:0]   exchanges;
    logic [7:0]           min_spacing;
    logic [RETRY_W-1:0]   retry_limit;
    logic [11:0]          burst_duration;
    logic [TICK_W-1:0]    burst_period;
  } sess_cfg_t;

  // State, window words 3 (high half) and 2
  typedef struct packed {
    tick_t                 burst_start;
    logic [SEQ_W-1:0]      burst_seq;
    logic                  spare;
    logic                  linked;
    logic [AVG_SLOT_W-1:0] avg_slot;
    logic                  retry;
    logic [RETRY_W-1:0]    retries_left;
    logic [COUNT_W-1:0]    count;
    token_t                token;
    logic                  queued;
    gen_t                  gen;
    sess_state_e           state;
  } sess_state_t;

  // Follow-up stamps, window words 7 to 4
  typedef struct packed {
    ts_t         t4;
    ts_t         t1;
    logic [22:0] spare;
    logic        valid;
    token_t      token;
  } sess_fu_t;

  // State as kept in the session row, without linked
  typedef struct packed {
    tick_t                 burst_start;
    logic [SEQ_W-1:0]      burst_seq;
    logic [AVG_SLOT_W-1:0] avg_slot;
    logic                  retry;
    logic [RETRY_W-1:0]    retries_left;
    logic [COUNT_W-1:0]    count;
    token_t                token;
    logic                  queued;
    gen_t                  gen;
    sess_state_e           state;
  } sess_kept_t;

  // Follow-up stamps as kept in the session row, all zero when none are held
  typedef struct packed {
    token_t                token;
    ts_t                   t1;
    logic [FU_DELTA_W-1:0] delta;
  } fu_kept_t;

  // Dispatch queue entry
  typedef struct packed {
    session_t session;
    gen_t     gen;
  } disp_entry_t;

  // On the wheel: every waiting session, and a live one with a burst duration
  function automatic logic linked_of(sess_state_e state, logic [11:0] burst_duration);
    return (state == SS_WAIT) || (state == SS_LIVE && burst_duration != '0);
  endfunction

  // Expand a kept state
  function automatic sess_state_t state_view(sess_kept_t kept, logic linked);
    return
    '{
        burst_start: kept.burst_start,
        burst_seq: kept.burst_seq,
        spare: 1'b0,
        linked: linked,
        avg_slot: kept.avg_slot,
        retry: kept.retry,
        retries_left: kept.retries_left,
        count: kept.count,
        token: kept.token,
        queued: kept.queued,
        gen: kept.gen,
        state: kept.state
    }
    ;
  endfunction

  // Drop the derived bits of a state
  /* verilator lint_off UNUSEDSIGNAL */  // linked and spare are not kept
  function automatic sess_kept_t state_keep(sess_state_t st);
    return
    '{
        burst_start: st.burst_start,
        burst_seq: st.burst_seq,
        avg_slot: st.avg_slot,
        retry: st.retry,
        retries_left: st.retries_left,
        count: st.count,
        token: st.token,
        queued: st.queued,
        gen: st.gen,
        state: st.state
    }
    ;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Keep t1 and the turnaround t4 - t1, or nothing if it needs more than 32 bits
  function automatic fu_kept_t fu_keep(logic valid, token_t token, ts_t t1, ts_t t4);
    ts_t delta;
    delta = t4 - t1;
    if (!valid || delta[TS_W-1:FU_DELTA_W] != '0) begin
      return '0;
    end
    return '{token: token, t1: t1, delta: delta[FU_DELTA_W-1:0]};
  endfunction

  // Expand kept stamps, with t4 = t1 + delta modulo 2^48
  function automatic sess_fu_t fu_view_of(fu_kept_t kept);
    return
    '{
        t4: kept.t1 + TS_W'(kept.delta),
        t1: kept.t1,
        spare: '0,
        valid: kept.token != '0,
        token: kept.token
    }
    ;
  endfunction

  // Token after t, skipping 0
  function automatic token_t next_token(token_t t);
    return (t == '1) ? token_t'(1) : t + 1'b1;
  endfunction

endpackage
