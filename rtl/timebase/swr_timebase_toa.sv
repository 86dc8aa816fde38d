// Arrival time assembly

module swr_timebase_toa
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                                      clk,
    input  logic                                      rst_n,
    input  logic         [CAL_ENTRIES-1:0][CAL_W-1:0] rx_cal,
    input  logic                                      in_valid,
    input  meas_result_t                              in_result,
    input  ts_t                                       in_base,
    input  logic signed  [   COARSE_W-1:0]            in_coarse,
    input  bw_e                                       in_bw,
    output logic                                      out_valid,
    output meas_result_t                              out_result,
    output ts_t                                       out_toa
);

  localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES);
  localparam int unsigned POS_W = COARSE_W + FP_FRAC_W + 1;
  localparam int unsigned PROD_W = POS_W + 13;
  localparam int unsigned DELAY_W = PROD_W - 6;
  localparam int unsigned STAGES = 5;

  logic [STAGES-1:0] valid_pipe;
  meas_result_t result_pipe[STAGES];
  bw_e bw_pipe[STAGES];

  ts_t stage1_base;
  logic signed [COARSE_W-1:0] stage1_coarse;
  logic signed [POS_W-1:0] stage2_pos;
  ts_t stage2_base;
  logic signed [PROD_W-1:0] stage3_high;
  logic signed [PROD_W-1:0] stage3_mid;
  logic signed [PROD_W-1:0] stage3_low;
  ts_t stage3_base;
  logic signed [PROD_W-1:0] stage4_product;
  ts_t stage4_base;
  logic signed [DELAY_W-1:0] stage5_delay;
  ts_t stage5_base;

  // Move valid, result and bandwidth along
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[STAGES-2:0], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    result_pipe[0] <= in_result;
    bw_pipe[0]     <= in_bw;
    for (int stage = 1; stage < STAGES; stage++) begin
      result_pipe[stage] <= result_pipe[stage-1];
      bw_pipe[stage]     <= bw_pipe[stage-1];
    end
  end

  // Capture the entry's base time and coarse index
  always_ff @(posedge clk) begin
    stage1_base   <= in_base;
    stage1_coarse <= in_coarse;
  end

  // Join coarse index and fraction, subtract the RX calibration
  logic [CAL_IDX_W-1:0] rx_index;
  logic signed [CAL_W-1:0] rx_latency;
  assign rx_index   = {result_pipe[0].chain, bw_pipe[0]};
  assign rx_latency = rx_cal[rx_index];

  always_ff @(posedge clk) begin
    stage2_pos  <= (POS_W'(stage1_coarse) <<< FP_FRAC_W) + POS_W'(result_pipe[0].fp_pos);
    stage2_base <= stage1_base - {{(TS_W - CAL_W) {rx_latency[CAL_W-1]}}, rx_latency};
  end

  // Multiply by 3125 as 2048 + 1024, 32 + 16 and 4 + 1
  logic signed [PROD_W-1:0] pos_wide;
  assign pos_wide = PROD_W'(stage2_pos);

  always_ff @(posedge clk) begin
    stage3_high <= (pos_wide <<< 11) + (pos_wide <<< 10);
    stage3_mid  <= (pos_wide <<< 5) + (pos_wide <<< 4);
    stage3_low  <= (pos_wide <<< 2) + pos_wide;
    stage3_base <= stage2_base;
  end

  always_ff @(posedge clk) begin
    stage4_product <= stage3_high + stage3_mid + stage3_low;
    stage4_base    <= stage3_base;
  end

  // Scale by Ts / 1024 with rounding half up
  logic [3:0] shift;
  logic signed [PROD_W-1:0] rounded;
  assign shift   = 4'd6 + 4'(bw_pipe[3]);
  assign rounded = stage4_product + (PROD_W'(1) <<< (shift - 4'd1));

  always_ff @(posedge clk) begin
    stage5_delay <= DELAY_W'(rounded >>> shift);
    stage5_base  <= stage4_base;
  end

  assign out_valid  = valid_pipe[STAGES-1];
  assign out_result = result_pipe[STAGES-1];
  assign out_toa    = stage5_base + TS_W'(stage5_delay);

endmodule
