// FIFO checker

module swr_fifo_chk #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned CAPACITY = 4,
    parameter int unsigned LEVEL_W = 3,
    parameter bit HELD_HEAD = 1'b0
) (
    input logic               clk,
    input logic               rst_n,
    input logic               flush,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [LEVEL_W-1:0] level
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n); a_level_bound :
  assert property (level <= LEVEL_W'(CAPACITY));

  a_empty_not_valid :
  assert property ((level == '0) |-> !out_valid);

  a_full_not_ready :
  assert property ((level == LEVEL_W'(CAPACITY)) |-> !in_ready);

  // A held-head FIFO may withdraw its head while the head goes to the RAM
  if (HELD_HEAD) begin : g_held
    a_head_stable :
    assert property (out_valid && !out_ready && !flush |=> !out_valid || $stable(out_data));
  end else begin : g_buffered
    a_head_holds :
    assert property (out_valid && !out_ready && !flush |=> out_valid && $stable(out_data));
  end

  a_level_step :
  assert property (!flush |=> level <= $past(level) + 1);

endmodule

bind swr_fifo swr_fifo_chk #(
    .WIDTH(WIDTH),
    .CAPACITY(DEPTH),
    .LEVEL_W(LEVEL_W)
) u_swr_fifo_chk (.*);

bind swr_fifo_ram swr_fifo_chk #(
    .WIDTH(WIDTH),
    .CAPACITY(HELD_HEAD ? DEPTH + 5 : DEPTH + 7),
    .LEVEL_W(LEVEL_W),
    .HELD_HEAD(HELD_HEAD)
) u_swr_fifo_chk (.*);
