// Shared arithmetic unit checker

module swr_arith_chk (
    input logic clk,
    input logic rst_n,
    input logic req_valid,
    input logic req_ready,
    input logic rsp_valid,
    input logic rsp0_valid,
    input logic rsp1_valid,
    input logic busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_one_answer :
  assert property (!(rsp0_valid && rsp1_valid));

  a_no_grant_while_busy :
  assert property (busy |-> !(req_valid && req_ready));

  a_answer_only_when_busy :
  assert property (rsp_valid |-> busy);

endmodule

bind swr_arith_arb swr_arith_chk u_swr_arith_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (server.req_valid),
    .req_ready (server.req_ready),
    .rsp_valid (server.rsp_valid),
    .rsp0_valid(client0.rsp_valid),
    .rsp1_valid(client1.rsp_valid),
    .busy      (busy)
);
