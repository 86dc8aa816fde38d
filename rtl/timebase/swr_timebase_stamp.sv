// Timing event and CFO capture

module swr_timebase_stamp
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                                     clk,
    input  logic                                     rst_n,
    input  logic        [CAL_ENTRIES-1:0][CAL_W-1:0] tx_cal,
    input  ts_t                                      time_now,
    input  epoch_t                                   epoch_now,
    input  logic                                     evt_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the lookup fields go to the frame table
    input  phy_evt_t                                 evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic                                     cfo_valid,
    input  phy_cfo_t                                 cfo,
    output logic                                     stamp_valid,
    output logic        [ FTAB_IDX_W-1:0]            stamp_index,
    output logic signed [   COARSE_W-1:0]            stamp_coarse,
    output ts_t                                      stamp_time,
    output epoch_t                                   stamp_epoch,
    output logic                                     cfo_wr_valid,
    output phy_cfo_t                                 cfo_wr
);

  localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES);
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = TS_W - LOW_W;

  logic stage_valid;
  logic [FTAB_IDX_W-1:0] stage_index;
  evt_kind_e stage_kind;
  logic [CHAIN_W-1:0] stage_chain;
  bw_e stage_bw;
  logic signed [COARSE_W-1:0] stage_coarse;
  logic [LOW_W-1:0] stage_low;
  logic stage_carry;
  logic [HIGH_W-1:0] stage_high;
  epoch_t stage_epoch;
  logic cfo_stage_valid;
  phy_cfo_t cfo_stage;

  // Stamp the event and add the sub-cycle phase to the low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid     <= 1'b0;
      cfo_stage_valid <= 1'b0;
    end else begin
      stage_valid     <= evt_valid;
      cfo_stage_valid <= cfo_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_index <= evt.tag[FTAB_IDX_W-1:0];
    stage_kind <= evt.kind;
    stage_chain <= evt.chain_field;
    stage_bw <= evt.bw;
    stage_coarse <= evt.coarse;
    {stage_carry, stage_low} <= {1'b0, time_now[LOW_W-1:0]} + (LOW_W + 1)'(evt.phase);
    stage_high <= time_now[TS_W-1:LOW_W];
    stage_epoch <= epoch_now;
    cfo_stage <= cfo;
  end

  // Finish the base time and add the TX calibration for a departure
  logic [CAL_IDX_W-1:0] tx_index;
  logic signed [CAL_W-1:0] tx_latency;
  ts_t base;
  assign tx_index = {stage_chain, stage_bw};
  assign tx_latency = tx_cal[tx_index];
  assign base = {stage_high + HIGH_W'(stage_carry), stage_low};

  assign stamp_valid = stage_valid;
  assign stamp_index = stage_index;
  assign stamp_coarse = stage_coarse;
  assign stamp_epoch = stage_epoch;
  assign stamp_time = (stage_kind == EVT_TX) ?
      base + {{(TS_W - CAL_W) {tx_latency[CAL_W-1]}}, tx_latency} : base;

  // Apply the CFO one cycle late, after its entry is allocated
  assign cfo_wr_valid = cfo_stage_valid;
  assign cfo_wr = cfo_stage;

endmodule
