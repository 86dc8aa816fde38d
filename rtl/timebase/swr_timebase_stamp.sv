// Timing event and CFO capture

module swr_timebase_stamp
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                         clk,
    input  logic                         rst_n,
    input  logic                         tx_cal_use,
    input  logic signed [     CAL_W-1:0] tx_cal_data,
    input  ts_t                          time_now,
    input  epoch_t                       epoch_now,
    input  logic                         evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the kind and the tag's high bits go to the frame table
    input  phy_evt_t                     evt,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                         stamp_valid,
    output logic        [FTAB_IDX_W-1:0] stamp_index,
    output epoch_t                       stamp_epoch,
    output bw_e                          stamp_bw,
    output logic        [     MAP_W-1:0] stamp_map,
    output logic        [   CHAIN_W-1:0] stamp_chain,
    output logic signed [    TOFF_W-1:0] stamp_toff,
    output logic                         word_valid,
    output logic        [FTAB_IDX_W-1:0] word_index,
    output logic signed [  COARSE_W-1:0] word_coarse,
    output ts_t                          word_time
);

  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = TS_W - LOW_W;
  localparam int unsigned STEP_W = 3;

  logic stage_valid;
  logic [FTAB_IDX_W-1:0] stage_index;
  logic signed [CAL_W-1:0] stage_tx_cal;
  logic signed [COARSE_W-1:0] stage_coarse;
  logic [LOW_W-1:0] stage_low;
  logic stage_carry;
  logic [HIGH_W-1:0] stage_high;
  logic signed [STEP_W-1:0] stage_step;
  epoch_t stage_epoch;
  bw_e stage_bw;
  logic [MAP_W-1:0] stage_map;
  logic [CHAIN_W-1:0] stage_chain_field;
  logic signed [TOFF_W-1:0] stage_toff;

  // The frame table reads a TX event's calibration row in the event's cycle, so the entry is on
  // the read port in the cycle after, zero for RX and for an entry never written
  assign stage_tx_cal = tx_cal_use ? tx_cal_data : '0;

  // Track the event through its two writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
      word_valid  <= 1'b0;
    end else begin
      stage_valid <= evt_valid;
      word_valid  <= stage_valid;
    end
  end

  // Add the calibration to the low half in place, and keep the high half's step by both
  // carries less the calibration's sign for the write a cycle later, so no add spans all
  // 48 bits in one cycle
  logic [LOW_W:0] low_sum;
  logic signed [STEP_W-1:0] high_step;
  assign low_sum = {1'b0, stage_low} + {1'b0, LOW_W'(stage_tx_cal)};
  assign high_step = STEP_W'(stage_carry) + STEP_W'(low_sum[LOW_W]) -
      STEP_W'(stage_tx_cal[CAL_W-1]);

  // Stamp the event with the sub-cycle phase added to the low half, and hold its fields for
  // both writes. The next event comes two cycles later at the earliest, so it replaces them
  // only after the time word's write.
  always_ff @(posedge clk) begin
    if (evt_valid) begin
      stage_index <= evt.tag[FTAB_IDX_W-1:0];
      stage_coarse <= evt.coarse;
      {stage_carry, stage_low} <= {1'b0, time_now[LOW_W-1:0]} + (LOW_W + 1)'(evt.phase);
      stage_high <= time_now[TS_W-1:LOW_W];
      stage_epoch <= epoch_now;
      stage_bw <= evt.bw;
      stage_map <= evt.tone_map;
      stage_chain_field <= evt.chain_field;
      stage_toff <= evt.toff;
    end else if (stage_valid) begin
      stage_low  <= low_sum[LOW_W-1:0];
      stage_step <= high_step;
    end
  end

  assign word_index = stage_index;
  assign word_coarse = stage_coarse;
  assign word_time = {stage_high + HIGH_W'(stage_step), stage_low};

  assign stamp_valid = stage_valid;
  assign stamp_index = stage_index;
  assign stamp_epoch = stage_epoch;
  assign stamp_bw = stage_bw;
  assign stamp_map = stage_map;
  assign stamp_chain = stage_chain_field;
  assign stamp_toff = stage_toff;

endmodule
