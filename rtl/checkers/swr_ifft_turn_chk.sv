// IFFT sixteenth-turn rotator checker

module swr_ifft_turn_chk #(
    parameter int unsigned TURN_W = 4
) (
    input logic              clk,
    input logic              rst_n,
    input logic              clear,
    input logic              adv,
    input logic              in_valid,
    input logic [TURN_W-1:0] turn,
    input logic              less,
    input logic              sixteenth,
    input logic              eighth
);

  logic loaded;

  // Note the first load of the operand register, which has no reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loaded <= 1'b0;
    end else if (adv) begin
      loaded <= 1'b1;
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Only the turns that (p mod 4) x (2 bit_2 + bit_3) can give
  a_turn_set :
  assert property (disable iff (!rst_n || clear) turn inside {4'd0, 4'd1, 4'd2, 4'd3, 4'd4, 4'd6, 4'd9});

  // At most one scale of the first operand
  a_scale_onehot :
  assert property (disable iff (!rst_n || clear) loaded |-> $onehot0({less, sixteenth, eighth}));

  // Every turn class rotates a valid sample
  c_turn_sixteenth :
  cover property (disable iff (!rst_n || clear) adv && in_valid && sixteenth);

  c_turn_eighth :
  cover property (disable iff (!rst_n || clear) adv && in_valid && eighth);

  c_turn_quarter :
  cover property (disable iff (!rst_n || clear) adv && in_valid && less);

endmodule

bind swr_ifft_twiddle_const swr_ifft_turn_chk #(
    .TURN_W(TURN_W)
) u_swr_ifft_turn_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .clear    (clear),
    .adv      (adv),
    .in_valid (in_valid),
    .turn     (turn),
    .less     (operands_re.scale.less),
    .sixteenth(operands_re.scale.sixteenth),
    .eighth   (operands_re.scale.eighth)
);
