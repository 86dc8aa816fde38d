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

  localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES);

  // Event fields kept past the stamp, the phase is in the time
  typedef struct packed {
    evt_kind_e kind;
    tag_t tag;
    bw_e bw;
    logic [MAP_W-1:0] tone_map;
    logic [CHAIN_W-1:0] chain_field;
    logic signed [COARSE_W-1:0] coarse;
    logic signed [TOFF_W-1:0] toff;
  } evt_fields_t;

  logic stage_valid;
  evt_fields_t stage_evt;
  ts_t stage_base;
  epoch_t stage_epoch;
  logic cfo_stage_valid;
  phy_cfo_t cfo_stage;

  // Stamp the event with the sub-cycle phase added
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
    stage_evt       <= '{
        kind: evt.kind,
        tag: evt.tag,
        bw: evt.bw,
        tone_map: evt.tone_map,
        chain_field: evt.chain_field,
        coarse: evt.coarse,
        toff: evt.toff
    };
    stage_base      <= time_now + TS_W'(evt.phase);
    stage_epoch     <= epoch_now;
    cfo_stage       <= cfo;
  end

  // Add the TX calibration for a departure
  logic [CAL_IDX_W-1:0] tx_index;
  logic signed [CAL_W-1:0] tx_latency;
  assign tx_index = {stage_evt.chain_field, stage_evt.bw};
  assign tx_latency = tx_cal[tx_index];

  assign alloc_valid = stage_valid;
  assign alloc_evt = '{
          kind: stage_evt.kind,
          tag: stage_evt.tag,
          bw: stage_evt.bw,
          tone_map: stage_evt.tone_map,
          chain_field: stage_evt.chain_field,
          coarse: stage_evt.coarse,
          toff: stage_evt.toff,
          phase: '0
      };
  assign alloc_epoch = stage_epoch;
  assign alloc_time = (stage_evt.kind == EVT_TX) ?
      stage_base + {{(TS_W - CAL_W) {tx_latency[CAL_W-1]}}, tx_latency} : stage_base;

  // The CFO meets the allocation of its entry at the same edge
  assign cfo_wr_valid = cfo_stage_valid;
  assign cfo_wr = cfo_stage;

endmodule
