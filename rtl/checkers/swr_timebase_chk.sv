// Time base checker

module swr_timebase_chk
  import swr_pkg::*;
(
    input logic                            clk,
    input logic                            rst_n,
    input logic                            rsp_valid,
    input logic                            rsp_ready,
    input join_rsp_t                       rsp,
    input logic                            req_ready,
    input logic                            miss_valid,
    input logic                            load_miss,
    input logic                            load_pick,
    input logic         [FTAB_ENTRIES-1:0] live,
    input logic         [FTAB_ENTRIES-1:0] claimed,
    input logic                            lookup_hit,
    input logic                            evt_valid,
    input logic                            result_valid,
    input logic                            result_ready,
    input meas_result_t                    result_data,
    input logic                            result_busy,
    input logic                            path_release,
    input logic                            ram_we,
    input logic                            time_write,
    input logic                            stamp_valid,
    input logic                            info_write,
    input logic                            result_write_req,
    input logic                            result_write_grant,
    input logic                            result_done,
    input logic                            trim2_stb,
    input logic                            load2_stb,
    input epoch_t                          epoch,
    input logic                            cal_req,
    input logic                            cal_write,
    input logic         [             3:0] cal_index,
    input logic         [            15:0] cal_wdata,
    input logic         [             1:0] cal_wstrb,
    input logic                            cal_ack,
    input logic                            phy_cal_read,
    input logic                            cal_write_grant,
    input logic                            read_lost,
    input logic                            result_read_hold,
    input logic                            param_req,
    input logic                            param_gnt,
    input logic                            info_written_now,
    input logic                            fetch_read_grant,
    input logic                            result_read_grant
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Answer handshake
  a_rsp_hold :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp));

  // Causes leave only with a measured arrival time, and never the RTT floor
  a_rsp_causes :
  assert property (rsp_valid |-> (rsp.integrity == '0) ||
      (rsp.status == MEAS_DONE && !rsp.integrity.rtt_floor));

  a_miss_blocks_requests :
  assert property (miss_valid |-> !req_ready);

  a_one_answer_source :
  assert property (!(load_miss && load_pick));

  a_answer_register_free :
  assert property (load_pick |-> !rsp_valid);

  // Frame table invariants
  a_claim_needs_live :
  assert property ((claimed & ~live) == '0);

  // Timing events at the least spacing, so no buffered write is lost
  a_event_spacing :
  assert property (evt_valid |=> !evt_valid);

  a_info_word_written :
  assert property (stamp_valid |-> info_write);

  a_time_word_written :
  assert property (time_write |-> ram_we);

  a_result_write_yields :
  assert property (result_write_grant |-> !time_write && !info_write);

  // A result waits for the PHY writes to end, never longer
  a_result_write_progress :
  assert property (result_write_req && !time_write && !info_write |-> result_write_grant);

  // Calibration port: the request holds until its acknowledge
  a_cal_req_hold :
  assert property (cal_req && !cal_ack |=> cal_req &&
                   $stable({cal_write, cal_index, cal_wdata, cal_wstrb}));

  a_cal_ack_needs_req :
  assert property (cal_ack |-> cal_req);

  // A TX event's calibration read never meets a write of a calibration row
  a_cal_read_alone :
  assert property (phy_cal_read |-> !cal_write_grant);

  a_read_lost_only_held :
  assert property (read_lost |-> result_read_hold);

  c_read_lost :
  cover property (read_lost);

  // Parameter reads: one read a cycle, never of a word being written
  a_param_grant_asked :
  assert property (param_gnt |-> param_req);

  a_param_grant_alone :
  assert property (param_gnt |-> !phy_cal_read && !info_written_now && !fetch_read_grant &&
                   !result_read_grant);

  a_param_waits_only_for_port :
  assert property (param_req && !phy_cal_read && !info_written_now |-> param_gnt);

  c_param_read_waits :
  cover property (param_req && !param_gnt);

  c_param_read_takes_held_word :
  cover property (param_gnt && result_read_hold);

  c_cal_write :
  cover property (cal_ack && cal_write);

  // Results and path release
  // Sample the reset with the ready, so a reset released on the clock edge does not race
  a_result_ready_when_idle :
  assert property (rst_n && !result_busy |-> result_ready);

  a_result_hold :
  assert property (result_valid && !result_ready |=> result_valid && $stable(result_data));

  a_release_follows_result :
  assert property (path_release |-> $past(rst_n) && $past(result_valid && result_ready));

  a_one_result_end :
  assert property (result_done |-> result_busy);

  // Epoch steps only on a trim or a load
  a_epoch_steps :
  assert property ($past(rst_n) && (epoch != $past(epoch)) |-> $past(trim2_stb || load2_stb));

  // Coverage of the answer paths and the write port
  c_deferred_answer :
  cover property ($past(rst_n) && load_pick && !$past(load_pick));

  c_miss_answer :
  cover property (load_miss);

  c_lookup_hit :
  cover property (lookup_hit);

  c_result_write_waits :
  cover property (result_write_req && !result_write_grant);

  c_events_at_least_spacing :
  cover property (evt_valid ##2 evt_valid);

endmodule

bind swr_timebase swr_timebase_chk u_swr_timebase_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .rsp_valid         (matcher.rsp_valid),
    .rsp_ready         (matcher.rsp_ready),
    .rsp               (matcher.rsp),
    .req_ready         (matcher.req_ready),
    .miss_valid        (u_ftab.miss_valid),
    .load_miss         (u_ftab.load_miss),
    .load_pick         (u_ftab.load_pick),
    .live              (u_ftab.live),
    .claimed           (u_ftab.claimed),
    .lookup_hit        (meas.lookup_hit),
    .evt_valid         (phy_evt_valid),
    .result_valid      (result.valid),
    .result_ready      (result.ready),
    .result_data       (result.data),
    .result_busy       (u_toa.busy),
    .path_release      (path_release),
    .ram_we            (u_ftab.ram_we),
    .time_write        (u_ftab.time_write),
    .stamp_valid       (u_ftab.stamp_valid),
    .info_write        (u_ftab.info_write),
    .result_write_req  (u_ftab.result_write_req),
    .result_write_grant(u_ftab.result_write_grant),
    .result_done       (u_ftab.result_done),
    .trim2_stb         (u_counter.trim2_stb),
    .load2_stb         (u_counter.load2_stb),
    .epoch             (epoch_now),
    .cal_req           (cal_port.req),
    .cal_write         (cal_port.write),
    .cal_index         (cal_port.index),
    .cal_wdata         (cal_port.wdata),
    .cal_wstrb         (cal_port.wstrb),
    .cal_ack           (cal_port.ack),
    .phy_cal_read      (u_ftab.phy_cal_read),
    .cal_write_grant   (u_ftab.cal_write_grant),
    .read_lost         (read_lost),
    .result_read_hold  (u_ftab.result_read_hold),
    .param_req         (meas.param_req),
    .param_gnt         (meas.param_gnt),
    .info_written_now  (u_ftab.info_written_now),
    .fetch_read_grant  (u_ftab.fetch_read_grant),
    .result_read_grant (u_ftab.result_read_grant)
);
