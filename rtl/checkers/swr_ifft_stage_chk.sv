// IFFT stage checker

module swr_ifft_stage_chk #(
    parameter int unsigned DELAY = 1,
    parameter int unsigned POS_W = 11,
    parameter int unsigned SEQ_W = 2
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             adv,
    input logic             do_fill,
    input logic             do_butterfly,
    input logic             do_pass,
    input logic             do_drain,
    input logic             line_push,
    input logic             line_pop,
    input logic             line_ready,
    input logic [POS_W-1:0] in_pos,
    input logic [SEQ_W-1:0] in_seq,
    input logic [POS_W-1:0] out_pos,
    input logic [SEQ_W-1:0] out_seq
);

  localparam int unsigned COUNT_W = $clog2(DELAY + 1) + 1;

  logic [COUNT_W-1:0] held;

  // Count the entries of the line
  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      held <= '0;
    end else begin
      held <= held + COUNT_W'(line_push) - COUNT_W'(line_pop);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Every step finds its operand and its output slot free
  a_drain_alone :
  assert property (disable iff (!rst_n || clear) adv && do_drain |-> !do_butterfly && !do_pass);

  a_sum_in_order :
  assert property (disable iff (!rst_n || clear) adv && do_butterfly |->
      out_pos == in_pos - POS_W'(DELAY) && out_seq == in_seq);

  a_pass_when_empty :
  assert property (disable iff (!rst_n || clear) adv && do_pass |-> held == '0 && !do_drain);

  a_line_holds_head :
  assert property (disable iff (!rst_n || clear) line_pop |-> held != '0 && line_ready);

  a_line_room :
  assert property (disable iff (!rst_n || clear) line_push && !line_pop |-> held < COUNT_W'(DELAY));

  c_drain :
  cover property (disable iff (!rst_n || clear) adv && do_drain && do_fill);

endmodule

bind swr_ifft_stage swr_ifft_stage_chk #(
    .DELAY(DELAY),
    .POS_W(POS_W),
    .SEQ_W(SEQ_W)
) u_swr_ifft_stage_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear       (clear),
    .adv         (adv),
    .do_fill     (do_fill),
    .do_butterfly(do_butterfly),
    .do_pass     (do_pass),
    .do_drain    (do_drain),
    .line_push   (line_push),
    .line_pop    (line_pop),
    .line_ready  (line_ready),
    .in_pos      (in_pos),
    .in_seq      (in_seq),
    .out_pos     (out_pos),
    .out_seq     (out_seq)
);
