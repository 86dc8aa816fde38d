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
    output logic                                     stamp_valid,
    output logic        [ FTAB_IDX_W-1:0]            stamp_index,
    output logic signed [   COARSE_W-1:0]            stamp_coarse,
    output ts_t                                      stamp_time,
    output epoch_t                                   stamp_epoch
);

  localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES);
  localparam int unsigned LOW_W = 24;
  localparam int unsigned HIGH_W = TS_W - LOW_W;

  logic stage_valid;
  logic [FTAB_IDX_W-1:0] stage_index;
  logic signed [CAL_W-1:0] stage_tx_cal;
  logic signed [COARSE_W-1:0] stage_coarse;
  logic [LOW_W-1:0] stage_low;
  logic stage_carry;
  logic [HIGH_W-1:0] stage_high;
  epoch_t stage_epoch;

  // Look up the TX calibration of the event's chain and bandwidth, zero for RX
  logic [CAL_IDX_W-1:0] tx_index;
  assign tx_index = {evt.chain_field, evt.bw};

  // Stamp the event and add the sub-cycle phase to the low half
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= 1'b0;
    end else begin
      stage_valid <= evt_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_index <= evt.tag[FTAB_IDX_W-1:0];
    stage_tx_cal <= (evt.kind == EVT_TX) ? tx_cal[tx_index] : '0;
    stage_coarse <= evt.coarse;
    {stage_carry, stage_low} <= {1'b0, time_now[LOW_W-1:0]} + (LOW_W + 1)'(evt.phase);
    stage_high <= time_now[TS_W-1:LOW_W];
    stage_epoch <= epoch_now;
  end

  // Finish the time word. The low half takes the calibration, and the high
  // half is picked from its neighbours by the two carries less the sign, so
  // no add runs across all 48 bits before the register file.
  logic [LOW_W:0] low_sum;
  logic cal_negative;
  logic [HIGH_W-1:0] high_down;
  logic [HIGH_W-1:0] high_up;
  logic [HIGH_W-1:0] high_up2;
  logic [HIGH_W-1:0] high_carry0;
  logic [HIGH_W-1:0] high_carry1;
  logic [HIGH_W-1:0] high_sum;
  assign low_sum = {1'b0, stage_low} + {1'b0, LOW_W'(stage_tx_cal)};
  assign cal_negative = stage_tx_cal[CAL_W-1];
  assign high_down = stage_high - 1'b1;
  assign high_up = stage_high + 1'b1;
  assign high_up2 = stage_high + HIGH_W'(2);

  always_comb begin
    unique case ({
      stage_carry, cal_negative
    })
      2'b01: begin
        high_carry0 = high_down;
        high_carry1 = stage_high;
      end
      2'b10: begin
        high_carry0 = high_up;
        high_carry1 = high_up2;
      end
      default: begin
        high_carry0 = stage_high;
        high_carry1 = high_up;
      end
    endcase
  end

  assign high_sum = low_sum[LOW_W] ? high_carry1 : high_carry0;

  assign stamp_valid = stage_valid;
  assign stamp_index = stage_index;
  assign stamp_coarse = stage_coarse;
  assign stamp_epoch = stage_epoch;
  assign stamp_time = {high_sum, low_sum[LOW_W-1:0]};

endmodule
