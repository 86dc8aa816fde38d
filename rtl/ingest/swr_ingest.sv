// Channel-estimate ingest

module swr_ingest
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    parameter  int unsigned NUM_CHAINS = 4,
    parameter  int unsigned LOG2N_MAX  = 11,
    parameter  int unsigned BW_MAX     = 3,
    localparam int unsigned LEVEL_W    = 10,
    localparam int unsigned BEAT_W     = 2 * TONE_W,
    localparam int unsigned ENERGY_W   = 36
) (
    input logic        clk,
    input logic        rst_n,
    input ingest_cfg_t cfg,

    input logic                    tone_valid,
    input logic       [BEAT_W-1:0] tone_data,
    input tone_user_t              tone_user,
    input logic                    tone_last,

    swr_ftab_meas_if.client ftab,
    swr_tbl_rd_if.client    map_rd,
    swr_win_if.unit         win,
    swr_cplx_if.src         out,
    swr_replay_if.ingest    replay,
    swr_cmul_if.owner       cmul,

    input  logic path_release,
    /* verilator lint_off SYMRSVDWORD */  // the team's name for the abandonment pulse
    output logic abort,
    /* verilator lint_on SYMRSVDWORD */
    output logic busy,

    output ingest_cnt_evt_t               cnt_event,
    output logic            [LEVEL_W-1:0] backlog_level,
    output logic            [LEVEL_W-1:0] backlog_high,

    output logic                  chain_valid,
    output chain_t                chain_index,
    output logic   [ENERGY_W-1:0] chain_energy,
    output logic   [  TONE_W-1:0] chain_peak,
    output logic                  chain_sat
);

  localparam int unsigned BACKLOG_DEPTH = 512;
  localparam int unsigned SIDE_DEPTH = 4;
  localparam int unsigned ANGLE_W = 24;
  localparam int unsigned OP_W = 18;
  localparam int unsigned PROD_W = 2 * OP_W + 1;

  logic flush;
  logic walk_busy;

  // Admission
  logic backlog_push;
  logic backlog_ready;
  logic [BEAT_W-1:0] backlog_in;
  logic side_push;
  logic side_in;
  logic admit;
  tag_t admit_tag;
  bw_e admit_bw;
  logic [CHAIN_W-1:0] admit_chains_m1;
  logic [MAP_W-1:0] admit_map;
  logic signed [TOFF_W-1:0] admit_toff;
  tone_map_cfg_t admit_desc;
  logic desc_req;
  logic [MAP_W-1:0] desc_map;
  logic desc_valid;
  tone_map_cfg_t desc_word;

  // Read the descriptor from the host's table, which grants the admission at once
  assign map_rd.req = desc_req;
  assign map_rd.index = TBL_AW'(TBL_MAP_BASE) + TBL_AW'(desc_map);
  assign desc_valid = map_rd.rvalid;
  assign desc_word = tone_map_cfg_t'(map_rd.rdata[$bits(tone_map_cfg_t)-1:0]);

  swr_ingest_admit #(
      .NUM_CHAINS(NUM_CHAINS),
      .LOG2N_MAX (LOG2N_MAX),
      .BW_MAX    (BW_MAX)
  ) u_admit (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .tone_valid     (tone_valid),
      .tone_data      (tone_data),
      .tone_user      (tone_user),
      .tone_last      (tone_last),
      .busy           (walk_busy || abort),
      .release_path   (path_release),
      .ftab           (ftab),
      .backlog_valid  (backlog_push),
      .backlog_ready  (backlog_ready),
      .backlog_data   (backlog_in),
      .side_valid     (side_push),
      .side_sat       (side_in),
      .admit          (admit),
      .admit_tag      (admit_tag),
      .admit_bw       (admit_bw),
      .admit_chains_m1(admit_chains_m1),
      .admit_map      (admit_map),
      .admit_toff     (admit_toff),
      .admit_desc     (admit_desc),
      .abandon        (abort),
      .cnt_event      (cnt_event),
      .desc_req       (desc_req),
      .desc_map       (desc_map),
      .desc_valid     (desc_valid),
      .desc_word      (desc_word)
  );

  // Empty the path on abandonment and on release
  assign flush = abort || path_release;
  assign busy  = walk_busy;

  // Backlog and chain flags
  logic backlog_valid;
  logic backlog_pop;
  logic [BEAT_W-1:0] backlog_out;
  logic side_valid;
  logic side_pop;
  logic side_out;
  /* verilator lint_off UNUSEDSIGNAL */  // the side queue holds at most one measurement
  logic side_ready;
  logic [$clog2(SIDE_DEPTH+1)-1:0] side_level;
  /* verilator lint_on UNUSEDSIGNAL */

  swr_fifo_ram #(
      .WIDTH    (BEAT_W),
      .DEPTH    (BACKLOG_DEPTH),
      .HELD_HEAD(1'b1)
  ) u_backlog (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (backlog_push),
      .in_ready (backlog_ready),
      .in_data  (backlog_in),
      .out_valid(backlog_valid),
      .out_ready(backlog_pop),
      .out_data (backlog_out),
      .level    (backlog_level)
  );

  swr_fifo #(
      .WIDTH(1),
      .DEPTH(SIDE_DEPTH)
  ) u_side (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (side_push),
      .in_ready (side_ready),
      .in_data  (side_in),
      .out_valid(side_valid),
      .out_ready(side_pop),
      .out_data (side_out),
      .level    (side_level)
  );

  // Record the backlog high-water mark
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      backlog_high <= '0;
    end else if (backlog_level > backlog_high) begin
      backlog_high <= backlog_level;
    end
  end

  // Walk
  logic iss_valid;
  logic iss_zero;
  logic iss_record;
  logic iss_take;
  logic [BEAT_W-1:0] iss_data;
  logic [ANGLE_W-1:0] iss_phase;
  logic [7:0] iss_octant;
  logic iss_flat;
  logic [ANGLE_W-1:0] iss_theta;
  logic rec_rd_en;
  logic [IDX_W-1:0] rec_rd_addr;
  logic [2*REC_SMP_W-1:0] rec_rd_data;
  logic block_start;
  blk_info_t block_info;
  logic blk_sat_valid;
  logic blk_sat;
  logic credit_ok;
  logic block_idle;
  logic best_valid;
  chain_t best_chain;
  logic best_sat;
  logic grant;

  swr_ingest_walk u_walk (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .admit           (admit),
      .admit_tag       (admit_tag),
      .admit_bw        (admit_bw),
      .admit_map       (admit_map),
      .admit_chains_m1 (admit_chains_m1),
      .admit_toff      (admit_toff),
      .admit_desc      (admit_desc),
      .backlog_valid   (backlog_valid),
      .backlog_pop     (backlog_pop),
      .backlog_data    (backlog_out),
      .side_valid      (side_valid),
      .side_pop        (side_pop),
      .side_sat        (side_out),
      .win             (win),
      .iss_valid       (iss_valid),
      .iss_zero        (iss_zero),
      .iss_record      (iss_record),
      .iss_take        (iss_take),
      .iss_data        (iss_data),
      .iss_phase       (iss_phase),
      .iss_octant      (iss_octant),
      .iss_flat        (iss_flat),
      .iss_theta       (iss_theta),
      .rec_rd_en       (rec_rd_en),
      .rec_rd_addr     (rec_rd_addr),
      .block_start     (block_start),
      .block_info      (block_info),
      .blk_sat_valid   (blk_sat_valid),
      .blk_sat         (blk_sat),
      .credit_ok       (credit_ok),
      .block_idle      (block_idle),
      .best_chain      (best_chain),
      .best_sat        (best_sat),
      .replay_req_valid(replay.req_valid),
      .replay_req_pass (replay.req_pass),
      .replay_req_ready(replay.req_ready),
      .grant           (grant),
      .busy            (walk_busy)
  );

  // Coefficients
  logic mul_valid;
  logic signed [OP_W-1:0] mul_a_re;
  logic signed [OP_W-1:0] mul_a_im;
  logic signed [OP_W-1:0] mul_b_re;
  logic signed [OP_W-1:0] mul_b_im;
  logic [TONE_W-1:0] input_peak;

  swr_ingest_coef u_coef (
      .clk        (clk),
      .rst_n      (rst_n),
      .flush      (flush),
      .block_start(block_start),
      .iss_valid  (iss_valid),
      .iss_zero   (iss_zero),
      .iss_record (iss_record),
      .iss_take   (iss_take),
      .iss_data   (iss_data),
      .iss_phase  (iss_phase),
      .iss_octant (iss_octant),
      .iss_flat   (iss_flat),
      .iss_theta  (iss_theta),
      .rec_data   (rec_rd_data),
      .mul_valid  (mul_valid),
      .mul_a_re   (mul_a_re),
      .mul_a_im   (mul_a_im),
      .mul_b_re   (mul_b_re),
      .mul_b_im   (mul_b_im),
      .input_peak (input_peak)
  );

  // Complex multiplier, lent during the fit
  logic prod_valid;
  logic signed [PROD_W-1:0] prod_re;
  logic signed [PROD_W-1:0] prod_im;

  swr_ingest_cmul u_cmul (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .grant        (grant),
      .own_valid    (mul_valid),
      .own_a_re     (mul_a_re),
      .own_a_im     (mul_a_im),
      .own_b_re     (mul_b_re),
      .own_b_im     (mul_b_im),
      .own_out_valid(prod_valid),
      .prod_re      (prod_re),
      .prod_im      (prod_im),
      .lend         (cmul)
  );

  // Output, records and best chain
  swr_ingest_out u_out (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (flush),
      .hold         (abort),
      .iss_valid    (iss_valid),
      .prod_valid   (prod_valid),
      .prod_re      (prod_re),
      .prod_im      (prod_im),
      .block_start  (block_start),
      .block_info   (block_info),
      .blk_sat_valid(blk_sat_valid),
      .blk_sat      (blk_sat),
      .input_peak   (input_peak),
      .rec_rd_en    (rec_rd_en),
      .rec_rd_addr  (rec_rd_addr),
      .rec_rd_data  (rec_rd_data),
      .out          (out),
      .credit_ok    (credit_ok),
      .block_idle   (block_idle),
      .pass_done    (replay.pass_done),
      .best_valid   (best_valid),
      .best_chain   (best_chain),
      .best_sat     (best_sat),
      .chain_valid  (chain_valid),
      .chain_index  (chain_index),
      .chain_energy (chain_energy),
      .chain_peak   (chain_peak),
      .chain_sat    (chain_sat)
  );

  // Describe the best chain for the refinement
  assign replay.best_valid = best_valid;
  assign replay.best_chain = best_chain;
  assign replay.best_log2n = block_info.log2n;
  assign replay.best_map   = block_info.tone_map;

endmodule
