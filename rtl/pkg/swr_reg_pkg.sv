// Scrubwren FTM register map

package swr_reg_pkg;

  localparam int unsigned ADDR_W = 16;
  localparam int unsigned DATA_W = 32;

  typedef logic [ADDR_W-1:0] reg_addr_t;

  // Identification
  localparam logic [31:0] ID_VALUE = 32'h5357_5246;
  localparam logic [31:0] VERSION_VALUE = 32'h0001_0002;

  // Identification, control and status
  localparam reg_addr_t REG_ID = 16'h0000;
  localparam reg_addr_t REG_VERSION = 16'h0004;
  localparam reg_addr_t REG_BUILD = 16'h0008;
  localparam reg_addr_t REG_CTRL = 16'h000C;
  localparam reg_addr_t REG_STATUS = 16'h0010;
  localparam reg_addr_t REG_SPACE = 16'h0014;
  localparam reg_addr_t REG_RESERVED = 16'h0018;
  localparam reg_addr_t REG_TIME_LO = 16'h0020;
  localparam reg_addr_t REG_TIME_HI = 16'h0024;
  localparam reg_addr_t REG_IRQ_STATUS = 16'h0030;
  localparam reg_addr_t REG_IRQ_ENABLE = 16'h0034;
  localparam reg_addr_t REG_COAL_COUNT = 16'h0040;
  localparam reg_addr_t REG_COAL_TIME = 16'h0044;
  localparam reg_addr_t REG_DROP_THRESH = 16'h0048;

  // Time base
  localparam reg_addr_t REG_TB_INCR_FRAC = 16'h0100;
  localparam reg_addr_t REG_TB_INCR_INT = 16'h0104;
  localparam reg_addr_t REG_TB_RATE_TRIM = 16'h0108;
  localparam reg_addr_t REG_TB_PHASE_TRIM = 16'h010C;
  localparam reg_addr_t REG_TB_LOAD_LO = 16'h0110;
  localparam reg_addr_t REG_TB_LOAD_HI = 16'h0114;

  // Calibration, entry index 4 x chain + bandwidth
  localparam reg_addr_t REG_TX_CAL = 16'h0200;
  localparam reg_addr_t REG_RX_CAL = 16'h0240;

  // Ingest and tone-map descriptors, 8 bytes per map
  localparam reg_addr_t REG_INGEST_CTRL = 16'h0300;
  localparam reg_addr_t REG_MAP_CTRL = 16'h0380;
  localparam reg_addr_t REG_MAP_SIZE = 16'h0384;
  localparam int unsigned MAP_STRIDE = 8;

  // CIR, detector and refinement
  localparam reg_addr_t REG_CIR_TAIL = 16'h0400;
  localparam reg_addr_t REG_DET_NOISE_K = 16'h0404;
  localparam reg_addr_t REG_DET_PEAK_F = 16'h0408;
  localparam reg_addr_t REG_DET_WINDOW = 16'h040C;
  localparam reg_addr_t REG_DET_MIN_SNR = 16'h0410;
  localparam reg_addr_t REG_REFINE_CTRL = 16'h0420;

  // Ranging integrity
  localparam reg_addr_t REG_INTEG_CTRL = 16'h0440;
  localparam reg_addr_t REG_INTEG_LEAD = 16'h0444;
  localparam reg_addr_t REG_INTEG_SPREAD = 16'h0448;
  localparam reg_addr_t REG_INTEG_PREPATH = 16'h044C;
  localparam reg_addr_t REG_INTEG_PREPATH_K = 16'h0450;
  localparam reg_addr_t REG_INTEG_RTT_FLOOR = 16'h0454;

  // Exchanges and averaging
  localparam reg_addr_t REG_XCHG_TICK = 16'h0480;
  localparam reg_addr_t REG_XCHG_TIMEOUT = 16'h0484;
  localparam reg_addr_t REG_XCHG_REPORT_TIMEOUT = 16'h0488;
  localparam reg_addr_t REG_AVG_TRIM = 16'h0490;
  localparam reg_addr_t REG_AVG_CARRIER_RECIP = 16'h0494;

  // Counters, 4 bytes each
  localparam reg_addr_t REG_COUNTER = 16'h0500;

  // Results
  localparam reg_addr_t REG_RES_STATUS = 16'h0600;
  localparam reg_addr_t REG_RING_CTRL = 16'h0610;
  localparam reg_addr_t REG_RING_STATUS = 16'h0614;
  localparam reg_addr_t REG_RING_BASE_LO = 16'h0618;
  localparam reg_addr_t REG_RING_BASE_HI = 16'h061C;
  localparam reg_addr_t REG_RING_SIZE = 16'h0620;
  localparam reg_addr_t REG_RING_WR_INDEX = 16'h0624;
  localparam reg_addr_t REG_RING_RD_INDEX = 16'h0628;
  localparam reg_addr_t REG_RES_DATA = 16'h0640;
  localparam int unsigned RES_DATA_WORDS = 8;

  // Table windows, base and size in bytes
  localparam reg_addr_t WIN_TONE_BASE = 16'h2000;
  localparam int unsigned WIN_TONE_BYTES = 32'h800;
  localparam reg_addr_t WIN_PULSE_BASE = 16'h3000;
  localparam int unsigned WIN_PULSE_BYTES = 32'h800;
  localparam reg_addr_t WIN_SESSION_BASE = 16'h4000;
  localparam int unsigned WIN_SESSION_BYTES = 32'h2000;
  localparam int unsigned SESSION_WORDS = 8;
  localparam reg_addr_t WIN_ACTION_BASE = 16'h6000;
  localparam int unsigned WIN_ACTION_BYTES = 32'h400;

  // BUILD fields
  localparam int unsigned BUILD_CHAINS_LSB = 0;
  localparam int unsigned BUILD_LOG2N_LSB = 4;
  localparam int unsigned BUILD_SESSIONS_LSB = 8;
  localparam int unsigned BUILD_INITIATOR_BIT = 20;
  localparam int unsigned BUILD_AVG_BIT = 21;
  localparam int unsigned BUILD_RING_BIT = 22;

  // CTRL fields
  localparam int unsigned CTRL_INGEST_EN_BIT = 0;
  localparam int unsigned CTRL_REFINE_EN_BIT = 1;
  localparam int unsigned CTRL_XCHG_EN_BIT = 2;

  // STATUS fields
  localparam int unsigned STATUS_SWEEP_BIT = 0;
  localparam int unsigned STATUS_WIN_BUSY_BIT = 1;

  // Interrupt causes
  localparam int unsigned IRQ_RECORDS_BIT = 0;
  localparam int unsigned IRQ_RING_ERROR_BIT = 1;
  localparam int unsigned IRQ_DROP_BIT = 2;
  localparam int unsigned IRQ_STRAY_BIT = 3;
  localparam int unsigned IRQ_SWEEP_DONE_BIT = 4;
  localparam int unsigned IRQ_RING_IDLE_BIT = 5;
  localparam int unsigned IRQ_INTEGRITY_BIT = 6;
  localparam int unsigned IRQ_CAUSES = 7;

  // INTEG_CTRL fields, one enable a check in cause order
  localparam int unsigned INTEG_LEAD_BIT = 0;
  localparam int unsigned INTEG_SPREAD_BIT = 1;
  localparam int unsigned INTEG_PREPATH_BIT = 2;
  localparam int unsigned INTEG_RTT_FLOOR_BIT = 3;
  localparam int unsigned INTEG_PREPATH_GUARD_LSB = 16;

  // MAP_CTRL and MAP_SIZE fields
  localparam int unsigned MAP_VALID_BIT = 0;
  localparam int unsigned MAP_LOG2N_LSB = 4;
  localparam int unsigned MAP_BASE_LSB = 16;
  localparam int unsigned MAP_TONES_LSB = 0;
  localparam int unsigned MAP_TAPER_LSB = 16;

  // RING_CTRL and RING_STATUS fields
  localparam int unsigned RING_ENABLE_BIT = 0;
  localparam int unsigned RING_CACHE_LSB = 4;
  localparam int unsigned RING_PROT_LSB = 8;
  localparam int unsigned RING_IDLE_BIT = 0;
  localparam int unsigned RING_ERROR_BIT = 1;
  localparam int unsigned RING_RUNNING_BIT = 2;
  localparam int unsigned RING_BRESP_LSB = 8;
  localparam int unsigned RING_LOG2_MIN = 2;
  localparam int unsigned RING_LOG2_MAX = 16;
  localparam int unsigned RING_IDX_W = RING_LOG2_MAX;

  // Counter indices in the counter block
  localparam int unsigned CNT_NUM = 36;
  typedef enum int unsigned {
    CNT_DROP_BUSY        = 0,
    CNT_DROP_NOEVT       = 1,
    CNT_DROP_MAP         = 2,
    CNT_DROP_SIZE        = 3,
    CNT_DROP_OVFL        = 4,
    CNT_DROP_COUNT       = 5,
    CNT_DROP_INCMP       = 6,
    CNT_MEAS_DONE        = 7,
    CNT_MEAS_INVALID     = 8,
    CNT_FTAB_EVICT       = 9,
    CNT_FTAB_CLAIM_LOST  = 10,
    CNT_FTAB_ORPHAN      = 11,
    CNT_INGEST_MARK_LOST = 12,
    CNT_MATCH_DUP        = 13,
    CNT_MATCH_STALE      = 14,
    CNT_MATCH_OOO        = 15,
    CNT_MATCH_NO_BURST   = 16,
    CNT_MATCH_UNMATCHED  = 17,
    CNT_MATCH_PROTOCOL   = 18,
    CNT_AVG_BURSTS       = 19,
    CNT_AVG_ORPHANS      = 20,
    CNT_HOST_EXCHANGES   = 24,
    CNT_HOST_SUMMARIES   = 25,
    CNT_HOST_DELIVERED   = 26,
    CNT_HOST_RING_ERR    = 27,
    CNT_HOST_STRAY       = 28,
    CNT_INTEG_LEAD       = 32,
    CNT_INTEG_SPREAD     = 33,
    CNT_INTEG_PREPATH    = 34,
    CNT_INTEG_RTT_FLOOR  = 35
  } counter_e;
  localparam int unsigned CNT_DROP_FIRST = 0;
  localparam int unsigned CNT_DROP_NUM = 7;

  // Reset values
  localparam logic [31:0] CTRL_RESET = 32'h0000_0003;
  localparam logic [15:0] TB_INCR_INT_RESET = 16'd2352;
  localparam logic [31:0] TB_INCR_FRAC_RESET = 32'hF0F0_F0F1;
  localparam logic [15:0] GAP_LIMIT_RESET = 16'd4096;
  localparam logic [7:0] COAL_COUNT_RESET = 8'd8;
  localparam logic [23:0] COAL_TIME_RESET = 24'd42500;
  localparam logic [31:0] DROP_THRESH_RESET = 32'd1;
  localparam logic [19:0] XCHG_TICK_RESET = 20'd42500;
  localparam logic [23:0] XCHG_TIMEOUT_RESET = 24'd4250000;
  localparam logic [23:0] REPORT_TIMEOUT_RESET = 24'd16777215;
  localparam logic [7:0] AVG_TRIM_RESET = 8'd32;
  localparam logic [31:0] CARRIER_RECIP_RESET = 32'd0;
  localparam logic [7:0] FIT_TOL_RESET = 8'd8;
  localparam logic [4:0] RING_LOG2_RESET = 5'd8;
  localparam logic [3:0] RING_CACHE_RESET = 4'b0011;

  // Detector defaults from the refinement study at 80 MHz and 1024 points, but for the
  // minimum SNR: 18 dB, 6 dB over the noise threshold, so that noise alone is not credible
  localparam logic [10:0] CIR_TAIL_START_RESET = 11'd512;
  localparam logic [3:0] CIR_TAIL_LOG2_RESET = 4'd8;
  localparam logic [15:0] DET_NOISE_K_RESET = 16'd4096;
  localparam logic [15:0] DET_PEAK_F_RESET = 16'd8231;
  localparam logic [10:0] DET_WINDOW_RESET = 11'd64;
  localparam logic [10:0] DET_PRECURSOR_RESET = 11'd64;
  localparam logic [7:0] DET_MIN_SNR_RESET = 8'd48;
  localparam logic [15:0] REFINE_PATH_THRESH_RESET = 16'd2072;

  // Ranging-integrity defaults, which no accuracy channel trips
  localparam logic [3:0] INTEG_CTRL_RESET = 4'hF;
  localparam logic [10:0] INTEG_LEAD_RESET = 11'd24;
  localparam logic [19:0] INTEG_SPREAD_RESET = 20'd250000;
  localparam logic [10:0] INTEG_PREPATH_SPAN_RESET = 11'd64;
  localparam logic [10:0] INTEG_PREPATH_GUARD_RESET = 11'd8;
  localparam logic [15:0] INTEG_PREPATH_K_RESET = 16'd32768;
  localparam logic [31:0] INTEG_RTT_FLOOR_RESET = 32'd0;

endpackage
