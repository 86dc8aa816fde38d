// Time base and frame table

module swr_timebase
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input tb_cfg_t             cfg,
          swr_tbl_rd_if.client cal_rd,
          swr_cal_if.store     cal_port,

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

    output tb_cnt_evt_t cnt_event
);

  logic stamp_valid;
  logic [FTAB_IDX_W-1:0] stamp_index;
  epoch_t stamp_epoch;
  bw_e stamp_bw;
  logic [MAP_W-1:0] stamp_map;
  logic [CHAIN_W-1:0] stamp_chain_field;
  logic signed [TOFF_W-1:0] stamp_toff;
  logic word_valid;
  logic [FTAB_IDX_W-1:0] word_index;
  logic signed [COARSE_W-1:0] word_coarse;
  ts_t word_time;
  logic result_fire;
  tag_t result_tag;
  logic result_match;
  bw_e result_bw;
  logic read_req;
  logic read_time;
  logic read_hold;
  logic read_grant;
  ts_t read_stamp;
  logic signed [COARSE_W-1:0] read_coarse;
  epoch_t read_epoch;
  logic write_req;
  logic write_quality;
  logic write_grant;
  ts_t write_toa;
  epoch_t write_epoch;
  chain_t write_chain;
  fp_flags_t write_flags;
  logic [2:0] write_causes;
  logic [SNR_W-1:0] write_snr;
  logic [LOS_W-1:0] write_los;
  logic result_done;
  logic result_done_valid;
  logic result_written;
  logic read_lost;
  logic cal_read_req;
  logic [$clog2(CAL_ENTRIES)-1:0] cal_read_index;
  logic cal_read_grant;
  logic cal_write_req;
  logic [$clog2(CAL_ENTRIES)-1:0] cal_write_index;
  logic [CAL_W-1:0] cal_write_data;
  logic cal_write_grant;
  logic [CAL_ENTRIES-1:0] cal_written;
  logic [CAL_W-1:0] cal_rdata;
  logic tx_cal_use;

  swr_timebase_counter u_counter (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg),
      .time_now (time_now),
      .epoch_now(epoch_now)
  );

  swr_timebase_stamp u_stamp (
      .clk        (clk),
      .rst_n      (rst_n),
      .tx_cal_use (tx_cal_use),
      .tx_cal_data(cal_rdata),
      .time_now   (time_now),
      .epoch_now  (epoch_now),
      .evt_valid  (phy_evt_valid),
      .evt        (phy_evt),
      .stamp_valid(stamp_valid),
      .stamp_index(stamp_index),
      .stamp_epoch(stamp_epoch),
      .stamp_bw   (stamp_bw),
      .stamp_map  (stamp_map),
      .stamp_chain(stamp_chain_field),
      .stamp_toff (stamp_toff),
      .word_valid (word_valid),
      .word_index (word_index),
      .word_coarse(word_coarse),
      .word_time  (word_time)
  );

  // Release the path in the cycle after a result is taken
  assign result_fire = result.valid && result.ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      path_release <= 1'b0;
    end else begin
      path_release <= result_fire;
    end
  end

  swr_timebase_toa u_toa (
      .clk          (clk),
      .rst_n        (rst_n),
      .cal_rd       (cal_rd),
      .in_valid     (result.valid),
      .in_ready     (result.ready),
      .in_result    (result.data),
      .held_tag     (result_tag),
      .entry_match  (result_match),
      .entry_bw     (result_bw),
      .read_req     (read_req),
      .read_time    (read_time),
      .read_hold    (read_hold),
      .read_grant   (read_grant),
      .read_lost    (read_lost),
      .read_stamp   (read_stamp),
      .read_coarse  (read_coarse),
      .read_epoch   (read_epoch),
      .write_req    (write_req),
      .write_quality(write_quality),
      .write_grant  (write_grant),
      .write_toa    (write_toa),
      .write_epoch  (write_epoch),
      .write_chain  (write_chain),
      .write_flags  (write_flags),
      .write_causes (write_causes),
      .write_snr    (write_snr),
      .write_los    (write_los),
      .done         (result_done),
      .done_valid   (result_done_valid),
      .done_written (result_written)
  );

  swr_timebase_cal u_cal (
      .clk        (clk),
      .rst_n      (rst_n),
      .port       (cal_port),
      .read_req   (cal_read_req),
      .read_index (cal_read_index),
      .read_grant (cal_read_grant),
      .read_data  (cal_rdata),
      .write_req  (cal_write_req),
      .write_index(cal_write_index),
      .write_data (cal_write_data),
      .write_grant(cal_write_grant),
      .written    (cal_written)
  );

  swr_timebase_ftab u_ftab (
      .clk                 (clk),
      .rst_n               (rst_n),
      .alloc_valid         (phy_evt_valid),
      .alloc_evt           (phy_evt),
      .stamp_valid         (stamp_valid),
      .stamp_index         (stamp_index),
      .stamp_epoch         (stamp_epoch),
      .stamp_bw            (stamp_bw),
      .stamp_map           (stamp_map),
      .stamp_chain_field   (stamp_chain_field),
      .stamp_toff          (stamp_toff),
      .word_valid          (word_valid),
      .word_index          (word_index),
      .word_coarse         (word_coarse),
      .word_time           (word_time),
      .cfo_valid           (phy_cfo_valid),
      .cfo                 (phy_cfo),
      .result_tag          (result_tag),
      .result_match        (result_match),
      .result_bw           (result_bw),
      .result_read_req     (read_req),
      .result_read_time    (read_time),
      .result_read_hold    (read_hold),
      .result_read_grant   (read_grant),
      .read_stamp          (read_stamp),
      .read_coarse         (read_coarse),
      .read_epoch          (read_epoch),
      .result_write_req    (write_req),
      .result_write_quality(write_quality),
      .result_write_grant  (write_grant),
      .write_toa           (write_toa),
      .write_epoch         (write_epoch),
      .write_chain         (write_chain),
      .write_flags         (write_flags),
      .write_causes        (write_causes),
      .write_snr           (write_snr),
      .write_los           (write_los),
      .result_done         (result_done),
      .result_done_valid   (result_done_valid),
      .result_written      (result_written),
      .result_read_lost    (read_lost),
      .cal_read_req        (cal_read_req),
      .cal_read_index      (cal_read_index),
      .cal_read_grant      (cal_read_grant),
      .cal_write_req       (cal_write_req),
      .cal_write_index     (cal_write_index),
      .cal_write_data      (cal_write_data),
      .cal_write_grant     (cal_write_grant),
      .cal_written         (cal_written),
      .cal_rdata           (cal_rdata),
      .tx_cal_use          (tx_cal_use),
      .meas                (meas),
      .matcher             (matcher),
      .cnt_event           (cnt_event)
  );

endmodule
