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

  // Slot row in the slot store, rows 0 to 15
  typedef struct packed {
    logic [STAMP_W-1:0] stamp;
    slot_t partner;
    burst_t burst;
    logic [3:0] retries;
    xchg_status_e status;
    xstate_e xstate;
    gen_t gen;
    session_t session;
    token_t token;
  } srow_t;

  // One-bit slot fields that only stage 2 writes
  typedef struct packed {
    role_e role;
    logic  request;
    logic  primary;
    logic  member;
    logic  finish;
    logic  can_retry;
    logic  txd_seen;
    logic  rx_seen;
    logic  report_seen;
    logic  local_done;
  } sflag_t;

  typedef struct packed {
    logic role;
    logic request;
    logic primary;
    logic member;
    logic finish;
    logic can_retry;
    logic txd_seen;
    logic rx_seen;
    logic report_seen;
    logic local_done;
  } sflag_put_t;

  // A slot as stage 2 sees it, its row with its flags
  typedef struct packed {
    srow_t  row;
    sflag_t flag;
    logic   busy;
    logic   present;
    claim_e tx_state;
    logic   tx_joined;
    logic   tx_ok;
    claim_e rx_state;
    logic   rx_joined;
    logic   rx_ok;
    logic   step;
  } sview_t;

  // Flag vectors as the ports and stage 2 read them
  typedef struct packed {
    logic [XCHG_SLOTS-1:0]   busy;
    logic [XCHG_SLOTS-1:0]   present;
    logic [XCHG_SLOTS-1:0]   ended;
    logic [XCHG_SLOTS-1:0]   complete;
    logic [XCHG_SLOTS-1:0]   role;
    logic [XCHG_SLOTS-1:0]   request;
    logic [XCHG_SLOTS-1:0]   primary;
    logic [XCHG_SLOTS-1:0]   member;
    logic [XCHG_SLOTS-1:0]   finish;
    logic [XCHG_SLOTS-1:0]   can_retry;
    logic [XCHG_SLOTS-1:0]   txd_seen;
    logic [XCHG_SLOTS-1:0]   rx_seen;
    logic [XCHG_SLOTS-1:0]   report_seen;
    logic [XCHG_SLOTS-1:0]   local_done;
    logic [XCHG_SLOTS-1:0]   tx_joined;
    logic [XCHG_SLOTS-1:0]   tx_ok;
    logic [XCHG_SLOTS-1:0]   rx_joined;
    logic [XCHG_SLOTS-1:0]   rx_ok;
    logic [XCHG_SLOTS-1:0]   step;
    logic [XCHG_SLOTS-1:0]   rec_pend;
    logic [XCHG_SLOTS-1:0]   acc_pend;
    logic [XCHG_SLOTS-1:0]   avg_pend;
    logic [XCHG_SLOTS-1:0]   out_pend;
    claim_e [XCHG_SLOTS-1:0] tx_state;
    claim_e [XCHG_SLOTS-1:0] rx_state;
  } sflags_t;

  // What a record pass hands the emitter
  typedef struct packed {
    session_t session;
    token_t token;
    xchg_status_e status;
    logic [3:0] retries;
    role_e role;
    logic averaged;
    logic request;
    logic tx_valid;
    logic rx_valid;
    logic rx_joined;
    logic report_seen;
  } rec_info_t;

  // What an outcome pass hands the outcome register
  // A burst's end outcome also carries the partner and burst entry that its retirement frees
  typedef struct packed {
    session_t session;
    gen_t gen;
    token_t token;
    outcome_e kind;
    logic stamps;
    slot_t partner;
    burst_t burst;
    logic [COUNT_W-1:0] unused;
  } out_info_t;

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

  // Acknowledgments kept ahead of their frames, one for each lane of a burst
  localparam int unsigned EARLY_ACKS = 2;

  // Burst state, indexed from the table word and the burst's slots
  // The one-bit fields are flags in flops, and the rest sits in two rows of the slot store.
  typedef struct packed {
    logic used;
    logic live;
    logic closed;
    logic aborted;
    slot_t second;
    logic [COUNT_W-1:0] count;
    logic [COUNT_W-1:0] limit;
    token_t token;
    token_t newest;
    logic [EARLY_ACKS-1:0] ack_valid;
    token_t [EARLY_ACKS-1:0] ack_token;
    tag_t [EARLY_ACKS-1:0] ack_tag;
  } mburst_t;

  // What an open or re-send pass changes, decided beside the other passes
  typedef struct packed {
    logic write;
    slot_t target;
    srow_t row;
    sflag_t flag;
    sflag_put_t put;
    logic clear;
    logic [XCHG_SLOTS-1:0] busy_set;
    entry_t word;
    logic burst_write;
    logic burst_claim;
    burst_t burst_index;
    logic row0_write;
    logic protocol;
    logic done;
    logic drop;
    logic chain;
  } open_take_t;

  // Slot store, a 32x46 register file whose upper half holds the burst rows
  localparam int unsigned STORE_W = 46;
  localparam int unsigned STORE_DEPTH = 32;
  localparam int unsigned STORE_AW = $clog2(STORE_DEPTH);
  localparam int unsigned BURST_ROW0_W = SLOT_W + 2 * COUNT_W + 2 * TOKEN_W;
  localparam int unsigned BURST_ROW1_W = EARLY_ACKS * (TOKEN_W + TAG_W);

  typedef struct packed {
    slot_t second;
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

  function automatic logic [STORE_AW-1:0] slot_row(slot_t index);
    return {1'b0, index};
  endfunction

  // Split a burst entry into its rows, leaving out its flags
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic burst_row0_t row0_of(mburst_t burst);
    burst_row0_t row;
    row.second = burst.second;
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

  // Pipeline passes
  typedef enum logic [3:0] {
    PASS_OPEN    = 4'd0,
    PASS_SECOND  = 4'd1,
    PASS_RESEND  = 4'd2,
    PASS_EVENT   = 4'd3,
    PASS_REPORT  = 4'd4,
    PASS_DROP    = 4'd5,
    PASS_LANE    = 4'd6,
    PASS_ABORT   = 4'd7,
    PASS_CLOSE   = 4'd8,
    PASS_CHECK   = 4'd9,
    PASS_SWEEP   = 4'd10,
    PASS_RETIRE  = 4'd11,
    PASS_RECORD  = 4'd12,
    PASS_OUTCOME = 4'd13
  } pass_e;

  // A pass and the command fields it carries
  // The lane pass carries the burst's secondary slot in slot, and an abort pass its number.
  typedef struct packed {
    pass_e pass;
    logic [1:0] step;
    logic rx;
    session_t session;
    slot_t slot;
    token_t token;
    tag_t tag;
    logic [1:0] event_kind;
    tx_status_e status;
    logic fu_valid;
    token_t fu_token;
    logic avg;
  } cmd_t;

  // Passes that read their slot's row before the session row
  function automatic logic slot_first(pass_e pass);
    return pass == PASS_CHECK || pass == PASS_SWEEP || pass == PASS_RETIRE ||
        pass == PASS_RECORD || pass == PASS_OUTCOME;
  endfunction

  // Passes that read and write no session row
  function automatic logic rowless(pass_e pass);
    return pass == PASS_RETIRE || pass == PASS_RECORD || pass == PASS_OUTCOME;
  endfunction

  // Act cycle of a pass, counted from its issue
  function automatic logic [2:0] act_cycle(pass_e pass);
    case (pass)
      PASS_RESEND: return 3'd3;
      PASS_REPORT: return 3'd5;
      PASS_LANE: return 3'd4;
      PASS_RETIRE, PASS_RECORD, PASS_OUTCOME: return 3'd1;
      default: return 3'd2;
    endcase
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

  // Record of an ended slot from its staged data words
  // Only an exchange that went to the averaging unit has a floor answer for cause 4.
  function automatic xchg_rec_t build_record(
      rec_info_t info, logic [DATA_WORDS-1:0][DATA_W-1:0] words, logic rtt_floor);
    xchg_rec_t record;
    ts_t tx_stamp;
    ts_t rx_stamp;
    ts_t fu_ta;
    ts_t fu_tb;
    logic [CAUSE_W-1:0] causes;
    tx_stamp = words[WORD_TX][TS_W-1:0];
    rx_stamp = words[WORD_RX][TS_W-1:0];
    fu_ta = words[WORD_FU_LOW][TS_W-1:0];
    fu_tb = {words[WORD_FU_HIGH][TS_W-FU_SPLIT-1:0], words[WORD_FU_LOW][DATA_W-1:TS_W]};
    causes = info.rx_valid ? words[WORD_FU_HIGH][CAUSE_LSB+:CAUSE_W] : '0;
    record = '0;
    record.rtype = REC_EXCHANGE;
    record.status = info.status;
    record.session = info.session;
    record.token = info.token;
    record.role = info.role;
    record.burst_seq = XREC_SEQ_W'(words[WORD_TX][SEQ_LSB+:BURST_SEQ_W]);
    record.integrity = {rtt_floor && info.averaged, causes};
    record.toa_valid = info.rx_valid;
    if (info.rx_joined) begin
      record.toa_chain = 2'(words[WORD_FU_HIGH][CHAIN_LSB+:CHAIN_W]);
      record.snr = words[WORD_RX][TS_W+:SNR_W];
      record.los_ratio = words[WORD_RX][TS_W+SNR_W+:LOS_W];
    end
    if (info.role == ROLE_RESPONDER) begin
      record.retries = info.retries;
      record.t1 = info.tx_valid ? tx_stamp : '0;
      record.t4 = info.rx_valid ? rx_stamp : '0;
    end else begin
      record.retries = info.request ? info.retries : '0;
      record.t1 = info.report_seen ? fu_ta : '0;
      record.t2 = info.rx_valid ? rx_stamp : '0;
      record.t3 = info.tx_valid ? tx_stamp : '0;
      record.t4 = info.report_seen ? fu_tb : '0;
    end
    return record;
  endfunction

  // CFO of an ended slot, kept above the follow-up bits
  function automatic logic signed [CFO_W-1:0] staged_cfo(logic [DATA_WORDS-1:0][DATA_W-1:0] words);
    return words[WORD_FU_HIGH][CFO_LSB+:CFO_W];
  endfunction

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
