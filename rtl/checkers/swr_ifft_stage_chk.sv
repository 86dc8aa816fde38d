// IFFT stage checker

module swr_ifft_stage_chk #(
    parameter int unsigned PEND_W = 2
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              adv,
    input logic              do_butterfly,
    input logic              do_pass,
    input logic              do_drain,
    input logic              do_pop,
    input logic [PEND_W-1:0] pend_count,
    input logic              store_nonempty,
    input logic              store_head_valid,
    input logic              store_pop,
    input logic              r1_push_valid,
    input logic              r2_push_valid,
    input logic [       1:0] head_shift
);

  default clocking cb @(posedge clk);
  endclocking

  // Every step finds its operand and its output slot free
  a_butterfly_after_drain :
  assert property (disable iff (!rst_n || clear) adv && do_butterfly |-> pend_count == '0);

  a_pass_when_empty :
  assert property (disable iff (!rst_n || clear) adv && do_pass |->
      pend_count == '0 && !store_nonempty && !r1_push_valid && !r2_push_valid);

  a_head_present :
  assert property (disable iff (!rst_n || clear) adv && do_pop |->
      store_nonempty || r1_push_valid || r2_push_valid);

  a_line_prefetched :
  assert property (disable iff (!rst_n || clear) store_pop |-> store_head_valid);

  a_operand_rounded :
  assert property (disable iff (!rst_n || clear) adv && do_butterfly |-> head_shift == 2'd0);

  c_drain :
  cover property (disable iff (!rst_n || clear) adv && do_drain && !do_butterfly);

endmodule

bind swr_ifft_stage swr_ifft_stage_chk #(
    .PEND_W(PEND_W)
) u_swr_ifft_stage_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .clear           (clear),
    .adv             (adv),
    .do_butterfly    (do_butterfly),
    .do_pass         (do_pass),
    .do_drain        (do_drain),
    .do_pop          (do_pop),
    .pend_count      (pend_count),
    .store_nonempty  (store_nonempty),
    .store_head_valid(store_head_valid),
    .store_pop       (store_pop),
    .r1_push_valid   (r1_push_valid),
    .r2_push_valid   (r2_push_valid),
    .head_shift      (head_shift)
);
