// Timing event and CFO capture

module swr_timebase_stamp
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input  logic                                  clk,
    input  logic                                  rst_n,
    input  logic     [CAL_ENTRIES-1:0][CAL_W-1:0] tx_cal,
    input  ts_t                                   time_now,
    input  epoch_t                                epoch_now,
    input  logic                                  evt_valid,
    input  phy_evt_t                              evt,
    input  logic                                  cfo_valid,
    input  phy_cfo_t                              cfo,
    output logic                                  alloc_valid,
    output phy_evt_t                              alloc_evt,
    output ts_t                                   alloc_time,
    output epoch_t                                alloc_epoch,
    output logic                                  cfo_wr_valid,
    output phy_cfo_t                              cfo_wr
);

  localparam int unsigned CFO_DELAY = 3;
  localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES);

  logic stage1_valid;
  phy_evt_t stage1_evt;
  ts_t stage1_time;
  epoch_t stage1_epoch;
  logic stage2_valid;
  phy_evt_t stage2_evt;
  ts_t stage2_base;
  epoch_t stage2_epoch;
  logic [CFO_DELAY-1:0] cfo_pipe_valid;
  phy_cfo_t cfo_pipe[CFO_DELAY];

  // Stamp the event and add the sub-cycle phase
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage1_valid <= 1'b0;
      stage2_valid <= 1'b0;
    end else begin
      stage1_valid <= evt_valid;
      stage2_valid <= stage1_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage1_evt   <= evt;
    stage1_time  <= time_now;
    stage1_epoch <= epoch_now;
    stage2_evt   <= stage1_evt;
    stage2_base  <= stage1_time + TS_W'(stage1_evt.phase);
    stage2_epoch <= stage1_epoch;
  end

  // Add the TX calibration for a departure
  logic [CAL_IDX_W-1:0] tx_index;
  logic signed [CAL_W-1:0] tx_latency;
  assign tx_index = {stage2_evt.chain_field, stage2_evt.bw};
  assign tx_latency = tx_cal[tx_index];

  assign alloc_valid = stage2_valid;
  assign alloc_evt = stage2_evt;
  assign alloc_epoch = stage2_epoch;
  assign alloc_time = (stage2_evt.kind == EVT_TX) ?
      stage2_base + {{(TS_W - CAL_W) {tx_latency[CAL_W-1]}}, tx_latency} : stage2_base;

  // Delay the CFO one cycle past the allocation of its entry
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfo_pipe_valid <= '0;
    end else begin
      cfo_pipe_valid <= {cfo_pipe_valid[CFO_DELAY-2:0], cfo_valid};
    end
  end

  always_ff @(posedge clk) begin
    cfo_pipe[0] <= cfo;
    for (int stage = 1; stage < CFO_DELAY; stage++) begin
      cfo_pipe[stage] <= cfo_pipe[stage-1];
    end
  end

  assign cfo_wr_valid = cfo_pipe_valid[CFO_DELAY-1];
  assign cfo_wr = cfo_pipe[CFO_DELAY-1];

endmodule
