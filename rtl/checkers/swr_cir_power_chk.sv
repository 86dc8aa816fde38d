// CIR power checker

module swr_cir_power_chk
  import swr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       abort,
    input logic                       in_valid,
    input logic                       in_ready,
    input logic         [  IDX_W-1:0] in_idx,
    input logic                       in_last,
    input logic                       in_zoom,
    input logic         [LOG2N_W-1:0] in_log2n,
    input logic                       sum_valid,
    input cir_summary_t               sum,
    input logic         [8*PWR_W-1:0] super_max,
    input logic                       release_chain,
    input logic                       pwr_rd_en,
    input logic                       bmax_rd_en,
    input logic                       power_write,
    input logic                       fine_en
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  logic           take;
  logic [IDX_W:0] beats;

  assign take = in_valid && in_ready;

  // Count the beats of the chain
  always_ff @(posedge clk) begin
    if (!rst_n || abort) begin
      beats <= '0;
    end else if (take) begin
      beats <= in_last ? '0 : beats + 1'b1;
    end
  end

  a_no_zoom :
  assert property (take |-> !in_zoom);

  a_chain_length :
  assert property (take && in_last |-> beats + 1'b1 == (IDX_W + 1)'(1) << in_log2n);

  a_index_in_range :
  assert property (take |-> (in_idx >> in_log2n) == '0);

  a_hold_stalls :
  assert property (sum_valid |-> !in_ready);

  a_release_with_summary :
  assert property (release_chain |-> sum_valid);

  a_reads_with_summary :
  assert property (pwr_rd_en || bmax_rd_en |-> sum_valid);

  a_summary_stable :
  assert property (sum_valid && !release_chain && !abort |=> sum_valid && $stable(sum));

  a_super_max_stable :
  assert property (sum_valid && !release_chain && !abort |=> $stable(super_max));

  a_summary_clears :
  assert property (sum_valid && release_chain && !abort |=> !sum_valid);

  a_peak_in_range :
  assert property (sum_valid |-> (sum.peak_idx >> sum.log2n) == '0);

  // The fine port has the RAM only while no chain is stored or read
  a_fine_alone :
  assert property (fine_en |-> !power_write && !sum_valid);

  a_ready_after_release :
  assert property (release_chain && !abort |=> in_ready);

endmodule

bind swr_cir_power swr_cir_power_chk u_swr_cir_power_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .in_valid     (in.valid),
    .in_ready     (in.ready),
    .in_idx       (in.idx),
    .in_last      (in.last),
    .in_zoom      (in.info.zoom),
    .in_log2n     (in.info.log2n),
    .sum_valid    (rd.sum_valid),
    .sum          (rd.sum),
    .super_max    (rd.super_max),
    .release_chain(rd.release_chain),
    .pwr_rd_en    (rd.pwr_rd_en),
    .bmax_rd_en   (rd.bmax_rd_en),
    .power_write  (s3_valid),
    .fine_en      (fine.en)
);
