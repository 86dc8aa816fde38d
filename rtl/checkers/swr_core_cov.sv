// Core functional cover points

/* verilator lint_off UNUSEDSIGNAL */  // Each point reads only the fields it covers
module swr_core_cov
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_busy,

    // Tone stream and measurement path
    input logic tone_valid,
    input tone_user_t tone_user,
    input logic mark_valid,
    input meas_status_e mark_status,
    input logic no_event_drop,
    input logic meas_abort,
    input logic fp_valid,
    input logic fp_ready,
    input fp_result_t fp_data,
    input logic result_valid,
    input logic result_ready,
    input meas_result_t result_data,

    // Exchanges
    input logic req_valid,
    input logic req_ready,
    input mac_req_t req_data,
    input logic open_valid,
    input logic open_retry,
    input logic abort_valid,
    input logic abort_ready,
    input mtch_cnt_evt_t matcher_events,

    // Records, result space and interrupt
    input logic xrec_valid,
    input logic xrec_ready,
    input logic [REC_W-1:0] xrec_data,
    input logic srec_valid,
    input logic srec_ready,
    input logic [REC_W-1:0] srec_data,
    input logic [11:0] space,
    input logic ring_bvalid,
    input logic ring_bready,
    input logic [1:0] ring_bresp,
    input logic irq
);

  xchg_rec_t xrec;
  summary_rec_t srec;
  logic active;
  logic xrec_fire;
  logic srec_fire;
  logic fp_fire;
  logic result_fire;
  logic req_fire;

  assign xrec = xchg_rec_t'(xrec_data);
  assign srec = summary_rec_t'(srec_data);
  assign active = rst_n && !sweep_busy;
  assign xrec_fire = active && xrec_valid && xrec_ready && xrec.rtype == REC_EXCHANGE;
  assign srec_fire = active && srec_valid && srec_ready && srec.rtype == REC_SUMMARY;
  assign fp_fire = active && fp_valid && fp_ready;
  assign result_fire = active && result_valid && result_ready;
  assign req_fire = active && req_valid && req_ready;

  // Drop causes
  c_drop_busy :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_BUSY);
  // A tag without an RX event has no frame-table entry to mark, so watch its counter event
  c_drop_no_event :
  cover property (@(posedge clk) active && no_event_drop);
  c_drop_map :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_MAP);
  c_drop_size :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_SIZE);
  c_drop_overflow :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_OVFL);
  c_drop_count :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_COUNT);
  c_drop_incomplete :
  cover property (@(posedge clk) active && mark_valid && mark_status == MEAS_DROP_INCMP);
  c_meas_abort :
  cover property (@(posedge clk) active && meas_abort);

  // Channel corners
  c_tone_saturated :
  cover property (@(posedge clk) active && tone_valid && tone_user.sat);
  c_fp_wrapped :
  cover property (@(posedge clk) fp_fire && fp_data.credible && fp_data.flags.wrapped);
  c_fp_no_credible :
  cover property (@(posedge clk) fp_fire && !fp_data.credible);
  c_result_valid :
  cover property (@(posedge clk) result_fire && result_data.valid);
  c_result_invalid :
  cover property (@(posedge clk) result_fire && !result_data.valid);
  c_fit_reject :
  cover property (@(posedge clk) result_fire && result_data.flags.fit_reject);

  // Requests of both roles, re-sends and host aborts
  c_req_responder :
  cover property (@(posedge clk) req_fire && req_data.role == ROLE_RESPONDER);
  c_req_initiator :
  cover property (@(posedge clk) req_fire && req_data.role == ROLE_INITIATOR);
  c_req_followup :
  cover property (@(posedge clk) req_fire && req_data.fu_valid);
  c_resend :
  cover property (@(posedge clk) active && open_valid && open_retry);
  c_host_abort :
  cover property (@(posedge clk) active && abort_valid && abort_ready);

  // Matcher discard classes
  c_match_duplicate :
  cover property (@(posedge clk) active && matcher_events.duplicate);
  c_match_stale :
  cover property (@(posedge clk) active && matcher_events.stale);
  c_match_out_of_order :
  cover property (@(posedge clk) active && matcher_events.out_of_order);

  // Exchange record statuses
  c_rec_complete :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_COMPLETE);
  c_rec_failed :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_FAILED);

  // Ranging-integrity causes in records
  c_integrity_lead :
  cover property (@(posedge clk) xrec_fire && xrec.integrity.lead);
  c_integrity_spread :
  cover property (@(posedge clk) xrec_fire && xrec.integrity.spread);
  c_integrity_prepath :
  cover property (@(posedge clk) xrec_fire && xrec.integrity.prepath);
  c_integrity_rtt_floor :
  cover property (@(posedge clk) xrec_fire && xrec.integrity.rtt_floor);
  c_summary_flagged :
  cover property (@(posedge clk) srec_fire && srec.n_flagged != '0);
  c_rec_timeout :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_TIMEOUT);
  c_rec_invalid :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_INVALID);
  c_rec_no_report :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_NO_REPORT);
  c_rec_aborted :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_ABORTED);
  c_rec_time_step :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_TB_STEP);

  // A complete exchange whose local stamps straddle the 48-bit wrap
  c_rec_wrap_responder :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_COMPLETE &&
                  xrec.role == ROLE_RESPONDER && xrec.t4 < xrec.t1);
  c_rec_wrap_initiator :
  cover property (@(posedge clk) xrec_fire && xrec.status == XST_COMPLETE &&
                  xrec.role == ROLE_INITIATOR && xrec.t3 < xrec.t2);

  // Burst summaries
  c_summary_valid :
  cover property (@(posedge clk) srec_fire && srec.status == SST_VALID);
  c_summary_invalid :
  cover property (@(posedge clk) srec_fire && srec.status == SST_INVALID);

  // Result space running out, ring errors and the interrupt
  c_result_space_full :
  cover property (@(posedge clk) active && $past(active) && space == '0 && $past(space) != '0);
  c_ring_error :
  cover property (@(posedge clk) active && ring_bvalid && ring_bready && ring_bresp != 2'b00);
  c_irq :
  cover property (@(posedge clk) active && irq);

endmodule
/* verilator lint_on UNUSEDSIGNAL */

bind swr_core swr_core_cov u_swr_core_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .sweep_busy    (sweep_busy),
    .tone_valid    (s_tone_tvalid),
    .tone_user     (tone_user),
    .mark_valid    (ftab_meas.mark_valid),
    .mark_status   (ftab_meas.mark_status),
    .no_event_drop (ingest_events.drop[CNT_DROP_NOEVT]),
    .meas_abort    (meas_abort),
    .fp_valid      (fp_result.valid),
    .fp_ready      (fp_result.ready),
    .fp_data       (fp_result.data),
    .result_valid  (meas_result.valid),
    .result_ready  (meas_result.ready),
    .result_data   (meas_result.data),
    .req_valid     (mac_req.valid),
    .req_ready     (mac_req.ready),
    .req_data      (mac_req.data),
    .open_valid    (xchg.open_valid),
    .open_retry    (xchg.open_retry),
    .abort_valid   (xchg.abort_valid),
    .abort_ready   (xchg.abort_ready),
    .matcher_events(matcher_events),
    .xrec_valid    (xchg_rec.valid),
    .xrec_ready    (xchg_rec.ready),
    .xrec_data     (xchg_rec.data),
    .srec_valid    (summary_rec.valid),
    .srec_ready    (summary_rec.ready),
    .srec_data     (summary_rec.data),
    .space         (credit.space),
    .ring_bvalid   (m_axi_bvalid),
    .ring_bready   (m_axi_bready),
    .ring_bresp    (m_axi_bresp),
    .irq           (irq)
);
