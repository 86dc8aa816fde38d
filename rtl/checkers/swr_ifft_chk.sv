// IFFT checkers

module swr_ifft_chk
  import swr_pkg::*;
#(
    parameter int unsigned LOG2N_MAX = MAX_LOG2N
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     abort,
    input logic                     in_valid,
    input logic                     in_ready,
    input logic signed [TONE_W-1:0] in_re,
    input logic signed [TONE_W-1:0] in_im,
    input logic        [ IDX_W-1:0] in_idx,
    input logic                     in_last,
    input blk_info_t                in_info,
    input logic                     out_valid,
    input logic                     out_ready,
    input logic signed [ CIR_W-1:0] out_re,
    input logic signed [ CIR_W-1:0] out_im,
    input logic        [ IDX_W-1:0] out_idx,
    input logic                     out_last,
    input blk_info_t                out_info,
    input logic                     busy,
    input logic                     out_push,
    input logic                     out_room,
    input logic                     block_enter,
    input logic        [         2:0] blocks_inside,
    input logic                     norm_valid
);

  localparam int unsigned MAX_N = 1 << LOG2N_MAX;

  logic in_take;
  logic out_take;
  logic [IDX_W:0] in_count;
  logic [LOG2N_W-1:0] in_l;
  logic [IDX_W:0] out_count;
  logic [LOG2N_W-1:0] out_l;
  logic [31:0] in_blocks;
  logic [31:0] out_blocks;
  logic [MAX_N-1:0] seen;
  logic [LOG2N_W-1:0] beat_l;
  logic [LOG2N_W-1:0] head_l;

  assign in_take  = in_valid && in_ready;
  assign out_take = out_valid && out_ready;
  assign beat_l   = (in_count == '0) ? in_info.log2n : in_l;
  assign head_l   = (out_count == '0) ? out_info.log2n : out_l;

  // Follow both ports block by block
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      in_count <= '0;
      out_count <= '0;
      in_blocks <= '0;
      out_blocks <= '0;
      seen <= '0;
    end else begin
      if (in_take) begin
        if (in_count == '0) begin
          in_l <= in_info.log2n;
        end
        if (in_last) begin
          in_count  <= '0;
          in_blocks <= in_blocks + 1'b1;
        end else begin
          in_count <= in_count + 1'b1;
        end
      end
      if (out_take) begin
        if (out_count == '0) begin
          out_l <= out_info.log2n;
        end
        if (out_last) begin
          out_count <= '0;
          out_blocks <= out_blocks + 1'b1;
          seen <= '0;
        end else begin
          out_count <= out_count + 1'b1;
          seen[out_idx] <= 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  // Input handshake and block format
  a_in_hold :
  assert property (disable iff (!rst_n) in_valid && !in_ready && !abort |=>
      abort || (in_valid && $stable(
      {in_re, in_im, in_idx, in_last, in_info}
  )));

  a_in_size :
  assert property (disable iff (!rst_n) in_take |->
      beat_l >= LOG2N_W'(MIN_LOG2N) && beat_l <= LOG2N_W'(LOG2N_MAX));

  a_in_idx :
  assert property (disable iff (!rst_n) in_take |-> in_idx == IDX_W'(in_count));

  a_in_last :
  assert property (disable iff (!rst_n) in_take |->
      in_last == (in_count == (IDX_W + 1)'((1 << beat_l) - 1)));

  // Output handshake
  a_out_hold :
  assert property (disable iff (!rst_n) out_valid && !out_ready && !abort |=>
      abort || (out_valid && $stable(
      {out_re, out_im, out_idx, out_last, out_info}
  )));

  a_abort_quiet :
  assert property (disable iff (!rst_n) abort |-> !in_ready && !out_valid);

  // Exactly N outputs, each index once, none before the block's last input
  a_out_last :
  assert property (disable iff (!rst_n) out_take |->
      out_last == (out_count == (IDX_W + 1)'((1 << head_l) - 1)));

  a_out_idx_range :
  assert property (disable iff (!rst_n) out_take |-> (IDX_W + 1)'(out_idx) < (IDX_W + 1)'(1 << head_l));

  a_out_idx_once :
  assert property (disable iff (!rst_n) out_take |-> !seen[out_idx]);

  a_out_size_steady :
  assert property (disable iff (!rst_n) out_take && out_count != '0 |-> out_info.log2n == out_l);

  a_out_causal :
  assert property (disable iff (!rst_n) out_valid |-> in_blocks > out_blocks);

  // The output queue never overfills, and a block entry is reused only once its block has left
  a_out_queue_room :
  assert property (disable iff (!rst_n) out_push |-> out_room);

  a_block_entry_free :
  assert property (disable iff (!rst_n) block_enter |-> blocks_inside < 3'd4);

  // The normalizer never runs ahead of the output by a whole table
  a_norm_seq_behind :
  assert property (disable iff (!rst_n || abort) norm_valid |-> blocks_inside != '0);

  a_busy :
  assert property (disable iff (!rst_n) out_valid |-> busy);

endmodule

bind swr_ifft swr_ifft_chk #(
    .LOG2N_MAX(LOG2N_MAX)
) u_swr_ifft_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .in_valid     (in.valid),
    .in_ready     (in.ready),
    .in_re        (in.re),
    .in_im        (in.im),
    .in_idx       (in.idx),
    .in_last      (in.last),
    .in_info      (in.info),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_re       (out.re),
    .out_im       (out.im),
    .out_idx      (out.idx),
    .out_last     (out.last),
    .out_info     (out.info),
    .busy         (busy),
    .out_push     (out_push),
    .out_room     (out_room),
    .block_enter  (take && first_beat),
    .blocks_inside(blocks_inside),
    .norm_valid   (chain[0].valid)
);
