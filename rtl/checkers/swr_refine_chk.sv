// Refinement checker

module swr_refine_chk
  import swr_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               abort,
    input logic               fp_valid,
    input logic               fp_ready,
    input logic               req_valid,
    input logic               req_ready,
    input logic         [2:0] req_pass,
    input logic               mul_valid,
    input logic               grant,
    input logic               win_ack,
    input logic               res_valid,
    input logic               res_ready,
    input meas_result_t       res_data,
    input logic               path_release,
    input logic               fitting,
    input logic               fine_en,
    input logic               fine_allowed,
    input logic               product_back,
    input logic               product_expected,
    input logic               eval_done,
    input logic               local_done,
    input logic         [1:0] move_flags,
    input logic         [1:0] move_compare,
    input logic               round_step,
    input logic               settle_flag,
    input logic               settle_compare,
    input logic               acc_read,
    input logic               acc_borrow,
    input logic               list_fit_rd,
    input logic               list_eval_rd,
    input logic               list_re,
    input logic         [4:0] list_raddr,
    input logic               list_we,
    input logic         [4:0] list_waddr
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  a_result_holds :
  assert property (res_valid && !res_ready && !abort |=> res_valid && $stable(res_data));

  a_invalid_has_no_number :
  assert property (res_valid && !res_data.valid |-> res_data.fp_pos == '0);

  a_reject_is_invalid :
  assert property (res_valid && res_data.flags.fit_reject |-> !res_data.valid);

  a_release_after_accept :
  assert property (res_valid && res_ready |=> path_release);

  a_release_only_after_accept :
  assert property (path_release |-> $past(rst_n) && $past(res_valid && res_ready));

  a_no_take_while_offering :
  assert property (res_valid |-> !fp_ready);

  a_replay_holds :
  assert property (req_valid && !req_ready && !abort |=> req_valid && $stable(req_pass));

  a_multiply_granted :
  assert property (mul_valid |-> grant);

  a_grant_kept_while_fitting :
  assert property (fitting |-> grant);

  a_fine_port_in_zoom_or_fit :
  assert property (fine_en |-> fine_allowed);

  a_fine_port_free_after_abort :
  assert property (abort |=> !fine_en);

  a_product_latency :
  assert property (fitting |-> product_back == product_expected);

  a_move_flags_settled :
  assert property (local_done |-> move_flags == move_compare);

  a_settle_flag_settled :
  assert property (round_step |-> settle_flag == settle_compare);

  a_residual_settled :
  assert property (acc_read || eval_done |-> !acc_borrow);

  // The register file returns an unknown word on a read of the word written in that cycle
  a_list_no_read_of_write :
  assert property (list_re && list_we |-> list_raddr != list_waddr);

  a_list_one_reader :
  assert property (!(list_fit_rd && list_eval_rd));

  a_list_write_in_list :
  assert property (list_we |-> list_waddr[4:2] < 3'd5 && list_waddr[1:0] != 2'd3);

  a_window_ack_single :
  assert property (win_ack |=> !win_ack);

  c_fit_reject :
  cover property (res_valid && res_ready && res_data.flags.fit_reject);

  c_fit_valid :
  cover property (res_valid && res_ready && res_data.valid && !res_data.flags.fit_fallback);

  c_fp_taken :
  cover property (fp_valid && fp_ready);

endmodule

bind swr_refine swr_refine_chk u_swr_refine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort           (abort),
    .fp_valid        (fp_in.valid),
    .fp_ready        (fp_in.ready),
    .req_valid       (replay.req_valid),
    .req_ready       (replay.req_ready),
    .req_pass        (replay.req_pass),
    .mul_valid       (cmul.in_valid),
    .grant           (cmul.grant),
    .win_ack         (pulse_win.ack),
    .res_valid       (result.valid),
    .res_ready       (result.ready),
    .res_data        (result.data),
    .path_release    (path_release),
    .fitting         (state == T_FIT),
    .fine_en         (fine.en),
    .fine_allowed    (state == T_ZOOM || state == T_FIT),
    .product_back    (cmul.out_valid),
    .product_expected(u_fit.u_eval.tag_valid[2]),
    .eval_done       (u_fit.eval_done),
    .local_done      (u_fit.eval_done && u_fit.state == u_fit.S_LOCAL_WAIT),
    .move_flags      ({u_fit.minus_above, u_fit.plus_above}),
    .move_compare    ({u_fit.p_minus > u_fit.p_centre, u_fit.p_plus > u_fit.p_centre}),
    .round_step      (u_fit.state == u_fit.S_ROUND && u_fit.refit),
    .settle_flag     (u_fit.far_move),
    .settle_compare  (u_fit.tau_change >= 14'd16),
    .acc_read        (u_fit.u_eval.issue && u_fit.u_eval.issue_kind == 2'd1),
    .acc_borrow      (|{u_fit.u_eval.borrow_re, u_fit.u_eval.borrow_im}),
    .list_fit_rd     (u_fit.fit_list_rd),
    .list_eval_rd    (u_fit.eval_list_rd),
    .list_re         (u_fit.list_rd),
    .list_raddr      (u_fit.list_raddr),
    .list_we         (u_fit.list_we),
    .list_waddr      (u_fit.list_waddr)
);
