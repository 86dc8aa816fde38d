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

  // Dispatch queue entry
  typedef struct packed {
    session_t session;
    gen_t     gen;
  } disp_entry_t;

  // Token after t, skipping 0
  function automatic token_t next_token(token_t t);
    return (t == '1) ? token_t'(1) : t + 1'b1;
  endfunction

endpackage
