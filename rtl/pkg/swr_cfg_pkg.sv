// Scrubwren FTM host configuration

package swr_cfg_pkg;

  import swr_pkg::*;

  localparam int unsigned CAL_ENTRIES = MAX_CHAINS * 4;
  localparam int unsigned CAL_W = 16;
  localparam int unsigned TONE_CODE_AW = 13;

  // Time base
  typedef struct packed {
    logic [15:0] incr_int;
    logic [TS_FRAC_W-1:0] incr_frac;
    logic signed [TS_FRAC_W-1:0] rate_trim;
    logic phase_trim_stb;
    logic signed [31:0] phase_trim_ps;
    logic load_stb;
    ts_t load_value;
  } tb_cfg_t;

  // One tone map
  typedef struct packed {
    logic valid;
    logic [LOG2N_W-1:0] log2n;
    logic [TONE_CODE_AW-1:0] base;
    logic [IDX_W:0] tone_count;
    logic [IDX_W-1:0] taper_len;
  } tone_map_cfg_t;

  // Host table: RX calibration at {chain, bw} in bits [15:0], then one tone_map_cfg_t per map
  localparam int unsigned TBL_ENTRIES = CAL_ENTRIES + NUM_TONE_MAPS;
  localparam int unsigned TBL_AW = $clog2(TBL_ENTRIES);
  localparam int unsigned TBL_DW = 46;
  localparam int unsigned TBL_RX_CAL_BASE = 0;
  localparam int unsigned TBL_MAP_BASE = CAL_ENTRIES;
  localparam int unsigned TBL_RD_LATENCY = 1;

  typedef struct packed {
    logic enable;
    logic [15:0] gap_limit;
  } ingest_cfg_t;

  // CIR power and noise floor
  typedef struct packed {
    logic [IDX_W-1:0] tail_start;
    logic [3:0] tail_log2len;
  } cir_cfg_t;

  localparam int unsigned INTEG_SPREAD_W = 20;

  // First-path detector
  typedef struct packed {
    logic [15:0] noise_k;
    logic [15:0] peak_f;
    logic [IDX_W-1:0] window;
    logic [IDX_W-1:0] precursor;
    logic [SNR_W-1:0] min_snr;
    // Ranging integrity, checks 1 to 3
    logic lead_en;
    logic spread_en;
    logic prepath_en;
    logic [IDX_W-1:0] lead_span;
    logic [INTEG_SPREAD_W-1:0] spread_ps;
    logic [IDX_W-1:0] prepath_span;
    logic [IDX_W-1:0] prepath_guard;
    logic [15:0] prepath_k;
  } det_cfg_t;

  // Refinement
  typedef struct packed {
    logic enable;
    logic [7:0] fit_tol;
    logic [15:0] path_thresh;
  } refine_cfg_t;

  // Scheduler and matcher
  typedef struct packed {
    logic enable;
    logic [19:0] tick_cycles;
    logic [23:0] xchg_timeout;
    logic [23:0] report_timeout;
  } xchg_cfg_t;

  // RTT and averaging
  typedef struct packed {
    logic [7:0] trim_frac;
    logic [31:0] carrier_recip;
    // Ranging integrity, check 4
    logic rtt_floor_en;
    logic signed [31:0] rtt_floor;
  } avg_cfg_t;

  typedef struct packed {
    tb_cfg_t tb;
    ingest_cfg_t ingest;
    cir_cfg_t cir;
    det_cfg_t det;
    refine_cfg_t refine;
    xchg_cfg_t xchg;
    avg_cfg_t avg;
  } core_cfg_t;

endpackage
