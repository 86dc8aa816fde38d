// Time base and frame table

module swr_timebase
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input tb_cfg_t  cfg,
    input cal_cfg_t cal,

    input logic     phy_evt_valid,
    input phy_evt_t phy_evt,
    input logic     phy_cfo_valid,
    input phy_cfo_t phy_cfo,

    swr_ftab_meas_if.ftab meas,
    swr_ftab_join_if.ftab matcher,
    swr_vr_if.dst         result,

    output logic   path_release,
    output ts_t    time_now,
    output epoch_t epoch_now,

    output logic [31:0] cnt_meas_done,
    output logic [31:0] cnt_meas_invalid,
    output logic [31:0] cnt_evict,
    output logic [31:0] cnt_claim_lost,
    output logic [31:0] cnt_orphan
);

  logic alloc_valid;
  phy_evt_t alloc_evt;
  ts_t alloc_time;
  epoch_t alloc_epoch;
  logic cfo_wr_valid;
  phy_cfo_t cfo_wr;
  logic result_fire;
  meas_result_t result_data;
  ts_t snap_time;
  logic signed [COARSE_W-1:0] snap_coarse;
  bw_e snap_bw;
  logic toa_valid;
  meas_result_t toa_result;
  ts_t toa_value;

  swr_timebase_counter u_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .time_now (time_now),
      .epoch_now(epoch_now)
  );

  swr_timebase_stamp u_stamp (
      .clk         (clk),
      .rst_n       (rst_n),
      .tx_cal      (cal.tx_cal),
      .time_now    (time_now),
      .epoch_now   (epoch_now),
      .evt_valid   (phy_evt_valid),
      .evt         (phy_evt),
      .cfo_valid   (phy_cfo_valid),
      .cfo         (phy_cfo),
      .alloc_valid (alloc_valid),
      .alloc_evt   (alloc_evt),
      .alloc_time  (alloc_time),
      .alloc_epoch (alloc_epoch),
      .cfo_wr_valid(cfo_wr_valid),
      .cfo_wr      (cfo_wr)
  );

  // Accept results outside reset
  assign result.ready = rst_n;
  assign result_fire  = result.valid && result.ready;
  assign result_data  = result.data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_release <= 1'b0;
    end else begin
      path_release <= result_fire;
    end
  end

  swr_timebase_toa u_toa (
      .clk       (clk),
      .rst_n     (rst_n),
      .rx_cal    (cal.rx_cal),
      .in_valid  (result_fire),
      .in_result (result_data),
      .in_base   (snap_time),
      .in_coarse (snap_coarse),
      .in_bw     (snap_bw),
      .out_valid (toa_valid),
      .out_result(toa_result),
      .out_toa   (toa_value)
  );

  swr_timebase_ftab u_ftab (
      .clk             (clk),
      .rst_n           (rst_n),
      .alloc_valid     (alloc_valid),
      .alloc_evt       (alloc_evt),
      .alloc_time      (alloc_time),
      .alloc_epoch     (alloc_epoch),
      .cfo_valid       (cfo_wr_valid),
      .cfo             (cfo_wr),
      .result_valid    (toa_valid),
      .result          (toa_result),
      .result_toa      (toa_value),
      .snap_index      (result_data.tag[FTAB_IDX_W-1:0]),
      .snap_time       (snap_time),
      .snap_coarse     (snap_coarse),
      .snap_bw         (snap_bw),
      .meas            (meas),
      .matcher         (matcher),
      .cnt_meas_done   (cnt_meas_done),
      .cnt_meas_invalid(cnt_meas_invalid),
      .cnt_evict       (cnt_evict),
      .cnt_claim_lost  (cnt_claim_lost),
      .cnt_orphan      (cnt_orphan)
  );

endmodule
