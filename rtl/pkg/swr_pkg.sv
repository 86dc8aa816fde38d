// Scrubwren FTM shared definitions

package swr_pkg;

  // Build limits
  localparam int unsigned MAX_CHAINS = 4;
  localparam int unsigned MAX_LOG2N = 11;
  localparam int unsigned MIN_LOG2N = 6;
  localparam int unsigned MAX_SESSIONS = 256;
  localparam int unsigned NUM_TONE_MAPS = 8;
  localparam int unsigned FTAB_ENTRIES = 16;
  localparam int unsigned XCHG_SLOTS = 16;
  localparam int unsigned AVG_SLOTS = 8;
  localparam int unsigned AVG_DEPTH = 32;

  // Field widths
  localparam int unsigned TS_W = 48;
  localparam int unsigned TS_FRAC_W = 32;
  localparam int unsigned TAG_W = 8;
  localparam int unsigned FTAB_IDX_W = $clog2(FTAB_ENTRIES);
  localparam int unsigned SESSION_W = 8;
  localparam int unsigned TOKEN_W = 8;
  localparam int unsigned GEN_W = 4;
  localparam int unsigned CHAIN_W = $clog2(MAX_CHAINS);
  localparam int unsigned LOG2N_W = 4;
  localparam int unsigned IDX_W = MAX_LOG2N;
  localparam int unsigned BW_W = 2;
  localparam int unsigned MAP_W = $clog2(NUM_TONE_MAPS);
  localparam int unsigned SLOT_W = $clog2(XCHG_SLOTS);
  localparam int unsigned EPOCH_W = 4;

  // Sample and CIR widths
  localparam int unsigned TONE_W = 16;
  localparam int unsigned REC_SMP_W = 12;
  localparam int unsigned CIR_W = 18;
  localparam int unsigned PWR_W = 24;
  localparam int unsigned NOISE_FRAC_W = 4;  // fraction bits of the noise floor
  localparam int unsigned BEXP_W = 5;
  localparam int unsigned BLK_MAX_ENTRIES = 64;

  // PHY timing event fields
  localparam int unsigned COARSE_W = 16;
  localparam int unsigned TOFF_W = 16;
  localparam int unsigned PHASE_W = 12;
  localparam int unsigned CFO_W = 24;

  // First-path position in samples, signed, with a fraction
  localparam int unsigned FP_FRAC_W = 10;
  localparam int unsigned FP_W = IDX_W + 2 + FP_FRAC_W;
  localparam int unsigned SNR_W = 8;
  localparam int unsigned LOS_W = 8;

  // Host records
  localparam int unsigned REC_W = 256;
  localparam int unsigned MAC_FMT_W = 8;

  typedef logic [TS_W-1:0] ts_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [SESSION_W-1:0] session_t;
  typedef logic [TOKEN_W-1:0] token_t;
  typedef logic [GEN_W-1:0] gen_t;
  typedef logic [CHAIN_W-1:0] chain_t;
  typedef logic [SLOT_W-1:0] slot_t;
  typedef logic [EPOCH_W-1:0] epoch_t;

  // Channel bandwidth, sample period 50000 >> bw ps
  typedef enum logic [BW_W-1:0] {
    BW_20  = 2'd0,
    BW_40  = 2'd1,
    BW_80  = 2'd2,
    BW_160 = 2'd3
  } bw_e;

  typedef enum logic {
    ROLE_RESPONDER = 1'b0,
    ROLE_INITIATOR = 1'b1
  } role_e;

  // PHY timing event
  typedef enum logic {
    EVT_RX = 1'b0,
    EVT_TX = 1'b1
  } evt_kind_e;

  typedef struct packed {
    evt_kind_e kind;
    tag_t tag;
    bw_e bw;
    logic [MAP_W-1:0] tone_map;
    logic [CHAIN_W-1:0] chain_field;
    logic signed [COARSE_W-1:0] coarse;
    logic signed [TOFF_W-1:0] toff;
    logic [PHASE_W-1:0] phase;
  } phy_evt_t;

  typedef struct packed {
    tag_t tag;
    logic signed [CFO_W-1:0] cfo_hz;
  } phy_cfo_t;

  // Tone stream user field
  typedef struct packed {
    logic sat;
    tag_t tag;
    chain_t chain;
  } tone_user_t;

  // Measurement status kept in the frame table
  typedef enum logic [3:0] {
    MEAS_NONE       = 4'd0,
    MEAS_PENDING    = 4'd1,
    MEAS_DONE       = 4'd2,
    MEAS_INVALID    = 4'd3,
    MEAS_DROP_BUSY  = 4'd4,
    MEAS_DROP_NOEVT = 4'd5,
    MEAS_DROP_MAP   = 4'd6,
    MEAS_DROP_SIZE  = 4'd7,
    MEAS_DROP_OVFL  = 4'd8,
    MEAS_DROP_COUNT = 4'd9,
    MEAS_DROP_INCMP = 4'd10,
    MEAS_TX         = 4'd11
  } meas_status_e;

  // Per-block side information on sample streams
  typedef struct packed {
    tag_t tag;
    bw_e bw;
    logic [MAP_W-1:0] tone_map;
    logic [LOG2N_W-1:0] log2n;
    chain_t chain;
    logic zoom;
    logic [2:0] zoom_pass;
    logic last_chain;
    logic sat;
    logic ovf;
    logic [TONE_W-1:0] peak;
    logic [BEXP_W-1:0] bexp;
  } blk_info_t;

  // Per-chain CIR summary from the power unit
  typedef struct packed {
    tag_t tag;
    bw_e bw;
    chain_t chain;
    logic last_chain;
    logic [LOG2N_W-1:0] log2n;
    logic [BEXP_W-1:0] bexp;
    logic sat;
    logic ovf;
    logic [PWR_W-1:0] peak_pwr;
    logic [IDX_W-1:0] peak_idx;
    logic [PWR_W-1:0] noise_pwr;
  } cir_summary_t;

  // Detection flags
  typedef struct packed {
    logic no_credible;
    logic wrapped;
    logic sat;
    logic ovf;
    logic fit_reject;
    logic fit_fallback;
    logic [1:0] spare;
  } fp_flags_t;

  // Ranging-integrity causes, one bit a check
  typedef struct packed {
    logic rtt_floor;
    logic prepath;
    logic spread;
    logic lead;
  } integ_t;

  // Combined first path from the detector
  typedef struct packed {
    tag_t tag;
    bw_e bw;
    logic credible;
    chain_t chain;
    logic [LOG2N_W-1:0] log2n;
    logic signed [IDX_W+1:0] cross_idx;
    logic signed [IDX_W+1:0] peak_idx;
    logic [PWR_W-1:0] fp_pwr;
    logic [SNR_W-1:0] snr;
    logic [LOS_W-1:0] los_ratio;
    logic [IDX_W-1:0] los_spacing;
    logic [BEXP_W-1:0] bexp;
    fp_flags_t flags;
    integ_t integrity;
  } fp_result_t;

  // Measurement result written to the frame table
  typedef struct packed {
    tag_t tag;
    logic valid;
    chain_t chain;
    logic signed [FP_W-1:0] fp_pos;
    logic [SNR_W-1:0] snr;
    logic [LOS_W-1:0] los_ratio;
    logic [IDX_W-1:0] los_spacing;
    fp_flags_t flags;
    integ_t integrity;
  } meas_result_t;

  // Frame-table join answer to the matcher
  typedef struct packed {
    slot_t slot;
    tag_t tag;
    meas_status_e status;
    ts_t stamp;
    epoch_t epoch;
    logic signed [CFO_W-1:0] cfo_hz;
    logic [SNR_W-1:0] snr;
    logic [LOS_W-1:0] los_ratio;
    fp_flags_t flags;
    chain_t chain;
    integ_t integrity;
  } join_rsp_t;

  // MAC descriptors
  typedef struct packed {
    session_t session;
    token_t token;
    role_e role;
    logic [MAC_FMT_W-1:0] format;
    logic fu_valid;
    token_t fu_token;
    ts_t fu_t1;
    ts_t fu_t4;
  } mac_req_t;

  typedef enum logic [1:0] {
    TXS_ACKED  = 2'd0,
    TXS_NO_ACK = 2'd1,
    TXS_FAILED = 2'd2,
    TXS_SENT   = 2'd3
  } tx_status_e;

  typedef enum logic {
    TXK_FRAME = 1'b0,
    TXK_ACK   = 1'b1
  } tx_kind_e;

  typedef struct packed {
    session_t session;
    token_t token;
    tag_t tag;
    tx_kind_e kind;
    tx_status_e status;
  } mac_txdone_t;

  typedef enum logic [1:0] {
    RXK_RESPONSE = 2'd0,
    RXK_FRAME    = 2'd1,
    RXK_REPORT   = 2'd2
  } rx_kind_e;

  typedef struct packed {
    session_t session;
    token_t token;
    tag_t tag;
    rx_kind_e kind;
    logic fu_valid;
    token_t fu_token;
    ts_t fu_ta;
    ts_t fu_tb;
  } mac_rx_t;

  // Record types
  typedef enum logic [3:0] {
    REC_NONE     = 4'd0,
    REC_EXCHANGE = 4'd1,
    REC_SUMMARY  = 4'd2
  } rec_type_e;

  typedef enum logic [3:0] {
    XST_COMPLETE  = 4'd0,
    XST_FAILED    = 4'd1,
    XST_TIMEOUT   = 4'd2,
    XST_INVALID   = 4'd3,
    XST_NO_REPORT = 4'd4,
    XST_ABORTED   = 4'd5,
    XST_TB_STEP   = 4'd6
  } xchg_status_e;

  localparam int unsigned XREC_SEQ_W = 12;

  typedef struct packed {
    integ_t integrity;
    logic [XREC_SEQ_W-1:0] burst_seq;
    logic [SNR_W-1:0] snr;
    logic [LOS_W-1:0] los_ratio;
    ts_t t4;
    ts_t t3;
    ts_t t2;
    ts_t t1;
    logic [3:0] retries;
    logic [1:0] toa_chain;
    logic toa_valid;
    role_e role;
    token_t token;
    session_t session;
    xchg_status_e status;
    rec_type_e rtype;
  } xchg_rec_t;

  typedef enum logic [3:0] {
    SST_VALID   = 4'd0,
    SST_INVALID = 4'd1,
    SST_ABORTED = 4'd2
  } summary_status_e;

  typedef struct packed {
    logic [69:0] reserved;
    logic [5:0] n_flagged;
    integ_t integrity;
    logic [15:0] burst_seq;
    logic [47:0] variance;
    logic signed [31:0] rtt_min;
    logic signed [39:0] rtt_mean;
    logic [5:0] n_used;
    logic [5:0] n_stored;
    logic [5:0] n_dropped;
    logic [5:0] n_exchanges;
    session_t session;
    summary_status_e status;
    rec_type_e rtype;
  } summary_rec_t;

  // Complete initiator exchange for the averaging unit
  typedef struct packed {
    session_t session;
    logic [2:0] avg_slot;
    logic stamps_valid;
    ts_t t1;
    ts_t t2;
    ts_t t3;
    ts_t t4;
    logic signed [CFO_W-1:0] cfo_hz;
    integ_t integrity;
  } avg_xchg_t;

  // Counter events, one-cycle pulses into the host's counter file
  localparam int unsigned MEAS_DROP_CAUSES = 7;

  typedef struct packed {
    logic meas_done;
    logic meas_invalid;
    logic evict;
    logic claim_lost;
    logic orphan_cfo;
    logic orphan_result;
  } tb_cnt_evt_t;

  // Drops by cause, MEAS_DROP_BUSY in bit 0, and up to two lost marks a cycle
  typedef struct packed {
    logic [MEAS_DROP_CAUSES-1:0] drop;
    logic [1:0] mark_lost;
  } ingest_cnt_evt_t;

  typedef struct packed {
    logic duplicate;
    logic stale;
    logic out_of_order;
    logic no_burst;
    logic join_unmatched;
    logic protocol;
  } mtch_cnt_evt_t;

  typedef struct packed {
    logic bursts;
    logic orphans;
  } avg_cnt_evt_t;

  // Matcher to scheduler outcome
  typedef enum logic [1:0] {
    OUT_NEXT      = 2'd0,
    OUT_RETRY     = 2'd1,
    OUT_BURST_END = 2'd2
  } outcome_e;

  // Table window operation
  typedef enum logic [1:0] {
    WIN_READ   = 2'd0,
    WIN_WRITE  = 2'd1,
    WIN_ACTION = 2'd2
  } win_op_e;

  // Sample period in ps for a bandwidth
  function automatic logic [15:0] sample_period_ps(bw_e bw);
    return 16'd50000 >> bw;
  endfunction

endpackage
