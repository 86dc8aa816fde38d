// One-port RAM checker

module swr_ram_sp_chk #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    parameter int unsigned AW = 8
) (
    input logic             clk,
    input logic             en,
    input logic             we,
    input logic [   AW-1:0] addr
);

  default clocking cb @(posedge clk);
  endclocking

  // The wrapper has no reset, so the enable is checked from the first cycle it is known
  a_en_known :
  assert property (!$isunknown(en) |=> !$isunknown(en));

  a_we_known :
  assert property (en === 1'b1 |-> !$isunknown(we));

  a_addr_known :
  assert property (en === 1'b1 |-> !$isunknown(addr));

  a_addr_range :
  assert property (en === 1'b1 |-> {1'b0, addr} < (AW + 1)'(DEPTH));

  // Write data is not checked for unknown bits, because a read-modify-write of
  // a word that was never loaded carries its unknown half back legally

endmodule

bind swr_ram_sp swr_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH),
    .AW   (AW)
) u_swr_ram_sp_chk (.*);
