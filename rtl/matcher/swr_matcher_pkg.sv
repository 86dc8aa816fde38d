// Matcher slot and table types

package swr_matcher_pkg;

  import swr_pkg::*;

  localparam int unsigned TIMER_W = 24;
  localparam int unsigned SEQ_W = 5;
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned BURST_SEQ_W = 12;
  typedef logic [BURST_SEQ_W-1:0] burst_seq_t;

  // Exchange state of a slot
  typedef enum logic [2:0] {
    XS_FREE   = 3'd0,
    XS_WAIT   = 3'd1,
    XS_RETRY  = 3'd2,
    XS_REPORT = 3'd3,
    XS_END    = 3'd4
  } xstate_e;

  // Frame-table claim of a slot
  typedef enum logic [1:0] {
    CL_NONE   = 2'd0,
    CL_REQ    = 2'd1,
    CL_OUT    = 2'd2,
    CL_CANCEL = 2'd3
  } claim_e;

  // How a stage-2 step changes a claim
  typedef enum logic [1:0] {
    CLAIM_KEEP   = 2'd0,
    CLAIM_ASK    = 2'd1,
    CLAIM_CANCEL = 2'd2,
    CLAIM_CLEAR  = 2'd3
  } claim_op_t;

  // Void a claim that must go
  // A claim picked this cycle already reads CL_OUT, so it becomes a cancel.
  function automatic claim_e cancel_claim(claim_e state);
    case (state)
      CL_REQ:  return CL_NONE;
      CL_OUT:  return CL_CANCEL;
      default: return state;
    endcase
  endfunction

  // An early claim was taken by the frame table while an answer waited, which is not its own
  typedef struct packed {
    claim_e state;
    tag_t   tag;
    logic   early;
    logic   joined;
    logic   ok;
  } claim_t;

  // Slot data words in the register file, four a slot
  localparam int unsigned DATA_W = 64;
  localparam int unsigned DATA_WORDS = 4;
  localparam int unsigned DATA_AW = SLOT_W + $clog2(DATA_WORDS);
  localparam logic [1:0] WORD_TX = 2'd0;
  localparam logic [1:0] WORD_RX = 2'd1;
  localparam logic [1:0] WORD_FU_LOW = 2'd2;
  localparam logic [1:0] WORD_FU_HIGH = 2'd3;
  localparam int unsigned FU_SPLIT = DATA_W - TS_W;
  // The RX answer's CFO, chain and causes 1 to 3 sit above the follow-up's high bits
  localparam int unsigned CFO_LSB = TS_W - FU_SPLIT;
  localparam int unsigned CHAIN_LSB = CFO_LSB + CFO_W;
  localparam int unsigned CAUSE_W = 3;
  localparam int unsigned CAUSE_LSB = CHAIN_LSB + CHAIN_W;
  // Every slot's burst_seq sits above the TX stamp, and a burst slot's averaging slot below it
  localparam int unsigned SEQ_LSB = DATA_W - BURST_SEQ_W;
  localparam int unsigned AVG_W = 3;
  localparam int unsigned AVG_LSB = TS_W;

  // Coarse start stamps of the timeout sweep
  localparam int unsigned STAMP_W = 8;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned MIN_SHIFT = 2;

  // Bursts, at most one for every two slots
  localparam int unsigned BURSTS = XCHG_SLOTS / 2;
  localparam int unsigned BURST_W = $clog2(BURSTS);
  typedef logic [BURST_W-1:0] burst_t;

  // Per-session table word, xv in bit 0
  typedef struct packed {
    burst_t bidx;
    token_t last;
    slot_t  bslot;
    logic   bv;
    slot_t  rslot1;
    logic   rv1;
    slot_t  rslot0;
    logic   rv0;
    slot_t  xslot;
    logic   xv;
  } entry_t;

  localparam int unsigned ENTRY_W = $bits(entry_t);

  // Slot as the ports and stage 2 read it, assembled from the slot word and the flags
  typedef struct packed {
    // Allocation
    logic busy;
    logic primary;
    logic member;
    slot_t partner;
    burst_t burst;
    // Exchange
    xstate_e xstate;
    logic request;
    xchg_status_e status;
    session_t session;
    gen_t gen;
    role_e role;
    token_t token;
    logic can_retry;
    logic [3:0] retries;
    logic txd_seen;
    logic rx_seen;
    logic report_seen;
    logic local_done;
    claim_t tx;
    claim_t rx;
    logic rx_held;
    tag_t rx_held_tag;
    epoch_t epoch;
    logic step;
    // Delivery
    logic rec_pend;
    logic acc_pend;
    logic avg_pend;
    logic out_pend;
    logic finish;
  } mslot_t;

  // Slot fields that only stage 2 writes
  // The RX claim's tag is the newest tag asked, and the cancel tag stands in for it while a
  // newer claim is held behind the cancel.
  typedef struct packed {
    logic primary;
    logic member;
    slot_t partner;
    burst_t burst;
    xstate_e xstate;
    logic request;
    xchg_status_e status;
    session_t session;
    gen_t gen;
    role_e role;
    token_t token;
    logic can_retry;
    logic [3:0] retries;
    logic txd_seen;
    logic rx_seen;
    logic report_seen;
    logic local_done;
    tag_t tx_tag;
    tag_t rx_tag;
    tag_t cancel_tag;
    logic finish;
  } sword_t;

  // Queued open
  localparam int unsigned OPEN_SEQ_W = 12;
  typedef struct packed {
    session_t session;
    gen_t gen;
    role_e role;
    token_t token;
    logic retry;
    logic can_retry;
    logic [OPEN_SEQ_W-1:0] burst_seq;
    logic [COUNT_W-1:0] exchanges;
    logic [2:0] avg_slot;
  } open_cmd_t;

  localparam int unsigned OPEN_W = $bits(open_cmd_t);
  localparam int unsigned OPEN_DEPTH = XCHG_SLOTS;

  // Slot allocation for an open, chosen as stage 1 hands the open to stage 2
  typedef struct packed {
    slot_t  first;
    slot_t  second;
    logic   one_free;
    logic   two_free;
    burst_t burst;
    logic   burst_free;
  } alloc_t;

  // Slot fields a stage-2 step writes, one enable a field
  typedef struct packed {
    logic primary;
    logic member;
    logic partner;
    logic burst;
    logic session;
    logic can_retry;
    logic xstate;
    logic request;
    logic status;
    logic gen;
    logic role;
    logic token;
    logic retries;
    logic txd_seen;
    logic rx_seen;
    logic report_seen;
    logic local_done;
    logic tx_tag;
    logic tx_joined;
    logic tx_ok;
    logic rx_tag;
    logic rx_joined;
    logic rx_ok;
    logic rec_pend;
    logic out_pend;
    logic finish;
  } slot_write_t;

  // Acknowledgments kept ahead of their frames, one for each lane of a burst
  localparam int unsigned EARLY_ACKS = 2;

  // Burst state, indexed from the table word and the burst's slots
  // The one-bit fields are flags in flops, and the rest sits in two rows of the slot store.
  typedef struct packed {
    logic used;
    logic live;
    logic closed;
    logic aborted;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] limit;
    token_t token;
    token_t newest;
    logic [EARLY_ACKS-1:0] ack_valid;
    token_t [EARLY_ACKS-1:0] ack_token;
    tag_t [EARLY_ACKS-1:0] ack_tag;
  } mburst_t;

  // Slot store, a 32x46 register file whose upper half holds the burst rows
  localparam int unsigned STORE_W = 46;
  localparam int unsigned STORE_DEPTH = 32;
  localparam int unsigned STORE_AW = $clog2(STORE_DEPTH);
  localparam int unsigned BURST_ROW0_W = 2 * COUNT_W + 2 * TOKEN_W;
  localparam int unsigned BURST_ROW1_W = EARLY_ACKS * (TOKEN_W + TAG_W);

  typedef struct packed {
    token_t token;
    token_t newest;
    logic [COUNT_W-1:0] limit;
    logic [COUNT_W-1:0] count;
  } burst_row0_t;

  typedef struct packed {
    tag_t [EARLY_ACKS-1:0]   ack_tag;
    token_t [EARLY_ACKS-1:0] ack_token;
  } burst_row1_t;

  // Burst flags, kept in flops
  typedef struct packed {
    logic live;
    logic closed;
    logic aborted;
    logic [EARLY_ACKS-1:0] ack_valid;
  } burst_flags_t;

  function automatic logic [STORE_AW-1:0] burst_row(burst_t index, logic row);
    return {1'b1, index, row};
  endfunction

  // A slot's row holds its timeout stamp in the top bits
  localparam int unsigned STAMP_LSB = STORE_W - STAMP_W;

  function automatic logic [STORE_AW-1:0] slot_row(slot_t index);
    return {1'b0, index};
  endfunction

  // Split a burst entry into its rows, leaving out its flags
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic burst_row0_t row0_of(mburst_t burst);
    burst_row0_t row;
    row.token  = burst.token;
    row.newest = burst.newest;
    row.limit  = burst.limit;
    row.count  = burst.count;
    return row;
  endfunction

  function automatic burst_row1_t row1_of(mburst_t burst);
    burst_row1_t row;
    row.ack_tag   = burst.ack_tag;
    row.ack_token = burst.ack_token;
    return row;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Pipeline commands
  typedef enum logic [2:0] {
    CMD_OPEN  = 3'd0,
    CMD_ABORT = 3'd1,
    CMD_CLOSE = 3'd2,
    CMD_EVAL  = 3'd3,
    CMD_RX    = 3'd4,
    CMD_TXD   = 3'd5,
    CMD_SWEEP = 3'd6
  } cmd_kind_e;

  typedef struct packed {
    cmd_kind_e kind;
    session_t session;
    slot_t slot;
    token_t token;
    tag_t tag;
    logic [1:0] event_kind;
    tx_status_e status;
    logic fu_valid;
    token_t fu_token;
    burst_t burst;
    logic resume;
  } cmd_t;

  // Choose the burst entry whose rows and flags a pass uses
  // A slot check takes its slot's own entry, because after an abort the scheduler may open the
  // session again, and the session's word then names the new burst while the old one drains.
  function automatic burst_t pass_burst(cmd_kind_e kind, burst_t own, burst_t named);
    return (kind == CMD_EVAL || kind == CMD_SWEEP) ? own : named;
  endfunction

  // Counter steps from stage 2
  typedef struct packed {
    logic duplicate;
    logic stale;
    logic newer;
    logic no_burst;
    logic protocol;
  } bump_t;

  // Token classes of unmatched events
  typedef enum logic [1:0] {
    TC_DUPLICATE = 2'd0,
    TC_STALE     = 2'd1,
    TC_NEWER     = 2'd2
  } token_class_e;

  function automatic token_class_e classify(token_t token, token_t last);
    token_t distance;
    distance = last - token;
    if (distance == '0) begin
      return TC_DUPLICATE;
    end else if (!distance[TOKEN_W-1]) begin
      return TC_STALE;
    end
    return TC_NEWER;
  endfunction

  // Functions below read a few fields of a whole slot
  /* verilator lint_off UNUSEDSIGNAL */

  // Outcome kind of a slot that has one to give
  function automatic outcome_e outcome_of(mslot_t slot);
    if (slot.finish) begin
      return OUT_BURST_END;
    end else if (slot.xstate == XS_RETRY) begin
      return OUT_RETRY;
    end
    return OUT_NEXT;
  endfunction

  // Whether the outcome carries the follow-up stamps
  function automatic logic outcome_stamps(mslot_t slot);
    return slot.role == ROLE_RESPONDER && slot.xstate == XS_END && slot.status == XST_COMPLETE;
  endfunction

  // Whether an ended slot goes to the averaging unit
  function automatic logic needs_avg(mslot_t slot);
    return slot.role == ROLE_INITIATOR && !slot.request && !slot.finish;
  endfunction

  // Record of an ended slot from its staged data words
  // Only an exchange that went to the averaging unit has a floor answer for cause 4.
  function automatic xchg_rec_t build_record(mslot_t slot, logic [DATA_WORDS-1:0][DATA_W-1:0] words,
                                             logic rtt_floor);
    xchg_rec_t record;
    logic tx_valid;
    logic rx_valid;
    ts_t tx_stamp;
    ts_t rx_stamp;
    ts_t fu_ta;
    ts_t fu_tb;
    logic [CAUSE_W-1:0] causes;
    tx_valid = slot.tx.joined && slot.tx.ok;
    rx_valid = slot.rx.joined && slot.rx.ok;
    tx_stamp = words[WORD_TX][TS_W-1:0];
    rx_stamp = words[WORD_RX][TS_W-1:0];
    fu_ta = words[WORD_FU_LOW][TS_W-1:0];
    fu_tb = {words[WORD_FU_HIGH][TS_W-FU_SPLIT-1:0], words[WORD_FU_LOW][DATA_W-1:TS_W]};
    causes = rx_valid ? words[WORD_FU_HIGH][CAUSE_LSB+:CAUSE_W] : '0;
    record = '0;
    record.rtype = REC_EXCHANGE;
    record.status = slot.status;
    record.session = slot.session;
    record.token = slot.token;
    record.role = slot.role;
    record.burst_seq = XREC_SEQ_W'(words[WORD_TX][SEQ_LSB+:BURST_SEQ_W]);
    record.integrity = {rtt_floor && needs_avg(slot), causes};
    record.toa_valid = rx_valid;
    if (slot.rx.joined) begin
      record.toa_chain = 2'(words[WORD_FU_HIGH][CHAIN_LSB+:CHAIN_W]);
      record.snr = words[WORD_RX][TS_W+:SNR_W];
      record.los_ratio = words[WORD_RX][TS_W+SNR_W+:LOS_W];
    end
    if (slot.role == ROLE_RESPONDER) begin
      record.retries = slot.retries;
      record.t1 = tx_valid ? tx_stamp : '0;
      record.t4 = rx_valid ? rx_stamp : '0;
    end else begin
      record.retries = slot.request ? slot.retries : '0;
      record.t1 = slot.report_seen ? fu_ta : '0;
      record.t2 = rx_valid ? rx_stamp : '0;
      record.t3 = tx_valid ? tx_stamp : '0;
      record.t4 = slot.report_seen ? fu_tb : '0;
    end
    return record;
  endfunction

  // CFO of an ended slot, kept above the follow-up bits
  function automatic logic signed [CFO_W-1:0] staged_cfo(logic [DATA_WORDS-1:0][DATA_W-1:0] words);
    return words[WORD_FU_HIGH][CFO_LSB+:CFO_W];
  endfunction

  /* verilator lint_on UNUSEDSIGNAL */

  // Steps of a peer frame, an abort and a burst open, one slot each
  localparam logic [1:0] STEP_PRIMARY = 2'd0;
  localparam logic [1:0] STEP_SECONDARY = 2'd1;
  localparam logic [1:0] STEP_FOLLOW = 2'd0;
  localparam logic [1:0] STEP_DROP = 2'd1;
  localparam logic [1:0] STEP_OPEN = 2'd2;
  localparam logic [1:0] STEP_EXCHANGE = 2'd0;
  localparam logic [1:0] STEP_LANE0 = 2'd1;
  localparam logic [1:0] STEP_LANE1 = 2'd2;

  // Lowest slot of a vector, and a slot as a one-hot vector
  function automatic slot_t lowest(logic [XCHG_SLOTS-1:0] vector);
    slot_t index;
    index = '0;
    for (int i = XCHG_SLOTS - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = SLOT_W'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [XCHG_SLOTS-1:0] hot(slot_t index);
    logic [XCHG_SLOTS-1:0] vector;
    vector = '0;
    vector[index] = 1'b1;
    return vector;
  endfunction

endpackage
