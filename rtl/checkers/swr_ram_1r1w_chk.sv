// One-read one-write RAM checker

module swr_ram_1r1w_chk #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AW = 6
) (
    input logic             clk,
    input logic             re,
    input logic [   AW-1:0] raddr,
    input logic             we,
    input logic [   AW-1:0] waddr,
    input logic [WIDTH-1:0] wdata,
    input logic [WIDTH-1:0] wmask
);

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset, so the enables are checked from the first cycle they are known
  a_re_known :
  assert property (!$isunknown(re) |=> !$isunknown(re));

  a_we_known :
  assert property (!$isunknown(we) |=> !$isunknown(we));

  a_raddr_known :
  assert property (re === 1'b1 |-> !$isunknown(raddr));

  a_raddr_range :
  assert property (re === 1'b1 |-> {1'b0, raddr} < (AW + 1)'(DEPTH));

  a_waddr_known :
  assert property (we === 1'b1 |-> !$isunknown(waddr));

  a_waddr_range :
  assert property (we === 1'b1 |-> {1'b0, waddr} < (AW + 1)'(DEPTH));

  a_wdata_known :
  assert property (we === 1'b1 |-> !$isunknown(wdata & wmask));

endmodule

bind swr_ram_1r1w swr_ram_1r1w_chk #(
    .DEPTH     (DEPTH),
    .WIDTH     (WIDTH),
    .AW        (AW)
) u_swr_ram_1r1w_chk (.*);
