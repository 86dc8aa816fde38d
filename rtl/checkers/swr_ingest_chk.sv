// Ingest checker

module swr_ingest_chk
  import swr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             out_valid,
    input logic             out_ready,
    input logic      [15:0] out_re,
    input logic      [15:0] out_im,
    input logic      [10:0] out_idx,
    input logic             out_last,
    input blk_info_t        out_info,
    input logic             abort,
    input logic             backlog_push,
    input logic             backlog_ready,
    input logic             backlog_valid,
    input logic      [ 9:0] backlog_level,
    input logic             side_push,
    input logic             side_ready,
    input logic             fifo_push,
    input logic             fifo_ready,
    input logic             grant,
    input logic             iss_valid,
    input logic      [ 7:0] iss_octant,
    input logic             busy,
    input logic             admit,
    input logic      [ 1:0] mark_level,
    input logic             pass_done,
    input logic             chain_valid,
    input logic             desc_req,
    input logic             desc_gnt,
    input logic             desc_valid,
    input logic             param_req,
    input logic             param_gnt,
    input logic             param_retry,
    input logic             param_failed
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // Sample stream to the IFFT
  a_out_hold :
  assert property (out_valid && !out_ready && !abort |=> out_valid || abort);

  a_out_stable :
  assert property (out_valid && !out_ready && !abort |=> abort || $stable(
      {out_re, out_im, out_idx, out_last, out_info}
  ));

  a_no_transfer_on_abort :
  assert property (abort |-> !out_valid);

  // Queues never overflow
  a_backlog_push :
  assert property (backlog_push |-> backlog_ready);

  a_side_push :
  assert property (side_push |-> side_ready);

  a_output_fifo_push :
  assert property (fifo_push |-> fifo_ready);

  a_backlog_bound :
  assert property (backlog_level <= 10'd517);

  a_backlog_valid_level :
  assert property (backlog_valid |-> backlog_level != '0);

  a_mark_queue_bound :
  assert property (mark_level <= 2'd2);

  // Ownership of the multiplier and the path
  a_lend_when_idle :
  assert property (grant |-> !iss_valid);

  // Coefficient table index, whose entries past 128 are left open
  a_octant_folded :
  assert property (iss_valid |-> iss_octant <= 8'd128);

  a_abort_pulse :
  assert property (abort |=> !abort);

  a_admit_when_idle :
  assert property (admit |-> !busy);

  // Input delay: the descriptor granted at once and its word a cycle later, a parameter read
  // kept until granted or given up at step 1
  a_desc_granted :
  assert property (desc_req |-> desc_gnt);

  a_desc_latency :
  assert property (desc_valid == ($past(rst_n) && $past(desc_req)));

  a_param_retry_held :
  assert property (param_req && !param_gnt && !param_failed |=> param_req);

  c_param_retry :
  cover property (param_retry && param_gnt);

  c_param_failed :
  cover property (param_failed);

  // Coverage
  c_pass_done :
  cover property (pass_done);

  c_chain_end :
  cover property (chain_valid);

  c_abort :
  cover property (abort);

  c_grant :
  cover property ($past(rst_n) && $rose(grant));

endmodule

bind swr_ingest swr_ingest_chk u_swr_ingest_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .out_valid    (out.valid),
    .out_ready    (out.ready),
    .out_re       (out.re),
    .out_im       (out.im),
    .out_idx      (out.idx),
    .out_last     (out.last),
    .out_info     (out.info),
    .abort        (abort),
    .backlog_push (backlog_push),
    .backlog_ready(backlog_ready),
    .backlog_valid(backlog_valid),
    .backlog_level(backlog_level),
    .side_push    (side_push),
    .side_ready   (side_ready),
    .fifo_push    (u_out.prod_valid),
    .fifo_ready   (u_out.queue_ready),
    .grant        (grant),
    .iss_valid    (iss_valid),
    .iss_octant   (iss_octant),
    .busy         (walk_busy),
    .admit        (admit),
    .mark_level   (u_admit.queue_level),
    .pass_done    (replay.pass_done),
    .chain_valid  (chain_valid),
    .desc_req     (desc_req),
    .desc_gnt     (map_rd.gnt),
    .desc_valid   (desc_valid),
    .param_req    (ftab.param_req),
    .param_gnt    (ftab.param_gnt),
    .param_retry  (u_admit.pending1),
    .param_failed (u_admit.retry_failed)
);
