// First-path detector checker

module swr_fp_detect_chk
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       abort,
    input logic       sum_valid,
    input logic       release_chain,
    input logic       pwr_rd_en,
    input logic       bmax_rd_en,
    input logic       prepath_read,
    input logic [3:0] log2n,
    input logic       out_valid,
    input logic       out_ready,
    input fp_result_t out_data,
    input det_cfg_t   cfg
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  localparam int unsigned COUNT_W = 12;
  localparam int unsigned BMAX_READ_LIMIT = 17;
  localparam int unsigned PREPATH_READS = 8;
  localparam int unsigned LOCAL_READS = 18;

  logic [COUNT_W-1:0] bmax_reads;
  logic [COUNT_W-1:0] prepath_reads;
  logic [COUNT_W-1:0] pwr_reads;

  // Count the reads of the chain
  always_ff @(posedge clk) begin
    if (!rst_n || abort || release_chain) begin
      bmax_reads <= '0;
      prepath_reads <= '0;
      pwr_reads  <= '0;
    end else begin
      bmax_reads <= bmax_reads + COUNT_W'(bmax_rd_en && !prepath_read);
      prepath_reads <= prepath_reads + COUNT_W'(prepath_read);
      pwr_reads  <= pwr_reads + COUNT_W'(pwr_rd_en);
    end
  end

  // The search reads the maxima of at most two super-blocks, and one more
  // when it passes over a partial first block
  a_bmax_reads_bounded :
  assert property (bmax_reads <= COUNT_W'(BMAX_READ_LIMIT));

  a_prepath_reads_bounded :
  assert property (prepath_reads <= COUNT_W'(PREPATH_READS));

  a_prepath_read_is_bmax :
  assert property (prepath_read |-> bmax_rd_en);

  // and the words of at most two blocks and the local peak
  a_pwr_reads_bounded :
  assert property (sum_valid |->
      pwr_reads <= (COUNT_W'(2) << (log2n - 4'd6)) + COUNT_W'(LOCAL_READS));

  a_release_with_summary :
  assert property (release_chain |-> sum_valid);

  a_reads_with_summary :
  assert property (pwr_rd_en || bmax_rd_en |-> sum_valid);

  // Only the pre-path check reads block maxima beside the power reads
  a_one_read_kind :
  assert property (!(pwr_rd_en && bmax_rd_en && !prepath_read));

  a_out_holds :
  assert property (out_valid && !out_ready && !abort |=> out_valid && $stable(out_data));

  a_credible_flag :
  assert property (out_valid |-> out_data.credible != out_data.flags.no_credible);

  a_invalid_has_no_number :
  assert property (out_valid && !out_data.credible |->
      out_data.cross_idx == '0 && out_data.peak_idx == '0 && out_data.fp_pwr == '0 &&
      out_data.snr == '0 && out_data.los_ratio == '0 && out_data.los_spacing == '0 &&
      !out_data.flags.wrapped && out_data.integrity == '0);

  // Flag only the enabled checks, and never the RTT floor
  a_causes_enabled :
  assert property (out_valid |->
      (!out_data.integrity.lead || cfg.lead_en) && (!out_data.integrity.spread || cfg.spread_en) &&
      (!out_data.integrity.prepath || cfg.prepath_en) && !out_data.integrity.rtt_floor);

  // See each cause leave the detector
  c_lead :
  cover property (out_valid && out_ready && out_data.integrity.lead);

  c_spread :
  cover property (out_valid && out_ready && out_data.integrity.spread);

  c_prepath :
  cover property (out_valid && out_ready && out_data.integrity.prepath);

  a_credible_clean :
  assert property (out_valid && out_data.credible |->
      out_data.peak_idx >= out_data.cross_idx &&
      out_data.flags.wrapped == (out_data.cross_idx < 0));

  // The threshold is at least 1, so a credible first path has power
  a_credible_has_power :
  assert property (out_valid && out_data.credible |-> out_data.fp_pwr != '0);

  a_no_new_chain_while_offering :
  assert property (out_valid |-> !release_chain);

endmodule

bind swr_fp_detect swr_fp_detect_chk u_swr_fp_detect_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .sum_valid    (rd.sum_valid),
    .release_chain(rd.release_chain),
    .pwr_rd_en    (rd.pwr_rd_en),
    .bmax_rd_en   (rd.bmax_rd_en),
    .prepath_read (prepath_issue),
    .log2n        (rd.sum.log2n),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_data     (out.data),
    .cfg          (cfg)
);
