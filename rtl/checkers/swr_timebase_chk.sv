// Time base checker

module swr_timebase_chk
  import swr_pkg::*;
(
    input logic                         clk,
    input logic                         rst_n,
    input logic                         rsp_valid,
    input logic                         rsp_ready,
    input join_rsp_t                    rsp,
    input logic                         req_ready,
    input logic                         miss_valid,
    input logic                         load_miss,
    input logic                         load_pick,
    input logic      [FTAB_ENTRIES-1:0] live,
    input logic      [FTAB_ENTRIES-1:0] claimed,
    input logic                         lookup_hit,
    input logic                         result_valid,
    input logic                         result_ready,
    input logic                         path_release,
    input logic                         trim2_stb,
    input logic                         load2_stb,
    input epoch_t                       epoch
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Answer handshake
  a_rsp_hold :
  assert property (rsp_valid && !rsp_ready |=> rsp_valid && $stable(rsp));

  a_miss_blocks_requests :
  assert property (miss_valid |-> !req_ready);

  a_one_answer_source :
  assert property (!(load_miss && load_pick));

  // Frame table invariants
  a_claim_needs_live :
  assert property ((claimed & ~live) == '0);

  // Results and path release
  // Sample the reset with the ready, so a reset released on the clock edge does not race
  a_result_ready :
  assert property (rst_n |-> result_ready);

  a_release_follows_result :
  assert property (path_release |-> $past(result_valid && result_ready));

  // Epoch steps only on a trim or a load
  a_epoch_steps :
  assert property ((epoch != $past(epoch)) |-> $past(trim2_stb || load2_stb));

  // Coverage of the answer paths
  c_deferred_answer :
  cover property (load_pick && !$past(load_pick));

  c_miss_answer :
  cover property (load_miss);

  c_lookup_hit :
  cover property (lookup_hit);

endmodule

bind swr_timebase swr_timebase_chk u_swr_timebase_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .rsp_valid   (matcher.rsp_valid),
    .rsp_ready   (matcher.rsp_ready),
    .rsp         (matcher.rsp),
    .req_ready   (matcher.req_ready),
    .miss_valid  (u_ftab.miss_valid),
    .load_miss   (u_ftab.load_miss),
    .load_pick   (u_ftab.load_pick),
    .live        (u_ftab.live),
    .claimed     (u_ftab.claimed),
    .lookup_hit  (meas.lookup_hit),
    .result_valid(result.valid),
    .result_ready(result.ready),
    .path_release(path_release),
    .trim2_stb   (u_counter.trim2_stb),
    .load2_stb   (u_counter.load2_stb),
    .epoch       (epoch_now)
);
