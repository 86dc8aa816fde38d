// Matcher pass issue

module swr_matcher_issue
  import swr_pkg::*;
  import swr_matcher_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic sweep_busy,
    input logic pipe_busy,

    // Commands that wait
    input logic timeout_want,
    input slot_t timeout_slot,
    input logic head_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // an open carries its fields to stage 2 itself
    input open_cmd_t open_head,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic open_queued,
    input logic open_valid,
    input logic abort_valid,
    input session_t abort_session,
    input logic close_valid,
    input session_t close_session,
    input logic [XCHG_SLOTS-1:0] retire_later,
    input logic [XCHG_SLOTS-1:0] eval_q,
    input logic record_want,
    input slot_t record_slot,
    input logic record_avg,
    input logic outcome_want,
    input slot_t outcome_slot,
    input logic [XCHG_SLOTS-1:0] present,
    input logic fu_busy,
    input logic rx_valid,
    output logic rx_ready,
    /* verilator lint_off UNUSEDSIGNAL */  // the stamps go to the data port
    input mac_rx_t rx_event,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic txd_valid,
    output logic txd_ready,
    input mac_txdone_t txd_event,

    // Stage 2's act and the command in stages 1 and 2
    input logic s2_act,
    input logic s2_chain,
    /* verilator lint_off UNUSEDSIGNAL */  // the next pass keeps the command's own fields
    input cmd_t s2_chain_cmd,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic s2_park,
    input logic [XCHG_SLOTS-1:0] s2_park_lanes,
    input cmd_t r2_cmd,
    input logic s2_abort_done,
    input logic s2_close_done,
    input logic s2_open_done,

    output logic issue,
    output cmd_t issue_cmd,
    output logic take_timeout,
    output logic take_eval,
    output slot_t eval_pick,
    output logic take_rx,
    output logic open_busy,
    output logic frame_wait,
    output logic frame_held,
    output logic [XCHG_SLOTS-1:0] frame_hold
);

  logic can_issue;
  logic after_timeout;
  logic timeout_turn;
  logic last_timeout;
  logic take_chain;
  logic take_open;
  logic take_abort;
  logic take_close;
  logic take_retire;
  logic take_record;
  logic take_outcome;
  logic take_txd;
  logic take_lane;
  logic internal;
  logic mac_ok;
  logic favor_rx;
  logic rx_blocked;
  slot_t retire_pick;
  logic abort_busy;
  logic close_busy;
  logic chain_q;
  pass_e chain_pass;
  logic [1:0] chain_step;
  slot_t chain_slot;
  logic frame_wake;
  session_t frame_session;
  token_t frame_token;
  tag_t frame_tag;
  slot_t frame_second;
  logic [XCHG_SLOTS-1:0] frame_lanes;

  // Issue one pass at a time
  // The next pass of a command goes first. A waiting sweep check then issues ahead of any
  // command whenever the command issued last was not a sweep check.
  assign eval_pick = lowest(eval_q);
  assign retire_pick = lowest(retire_later);
  assign can_issue = rst_n && !sweep_busy && !pipe_busy;
  assign take_chain = can_issue && chain_q;
  assign timeout_turn = timeout_want && !last_timeout;
  assign after_timeout = can_issue && !chain_q && !timeout_turn;
  assign take_open = after_timeout && head_valid && !open_busy;

  // An open in the same cycle as the abort or close reaches the table first
  assign take_abort = after_timeout && !open_queued && !open_valid && abort_valid && !abort_busy;
  assign take_close = after_timeout && !open_queued && !open_valid && !take_abort &&
      close_valid && !close_busy;
  assign internal = open_queued || (abort_valid && !abort_busy) || (close_valid && !close_busy);
  assign take_retire = after_timeout && !internal && |retire_later;
  assign take_eval = after_timeout && !internal && !(|retire_later) && |eval_q;
  assign take_record = after_timeout && !internal && !(|retire_later) && !(|eval_q) && record_want;
  assign take_outcome = after_timeout && !internal && !(|retire_later) && !(|eval_q) &&
      !record_want && outcome_want;
  assign mac_ok = after_timeout && !internal && !(|retire_later) && !(|eval_q) &&
      !record_want && !outcome_want;

  // Wake a waiting frame once one of its burst's lanes holds no exchange, and give its lane
  // pass the RX port's turn
  assign frame_wake = frame_wait && |(frame_lanes & ~present);

  always_comb begin
    logic rx_side;
    rx_blocked = fu_busy && rx_event.fu_valid;
    rx_side = frame_wait ? frame_wake : rx_valid && !rx_blocked;
    rx_ready = mac_ok && !frame_wait && !rx_blocked && (!txd_valid || favor_rx);
    take_lane = mac_ok && frame_wake && (!txd_valid || favor_rx);
    txd_ready = mac_ok && (!rx_side || !favor_rx);
  end

  assign take_rx = rx_valid && rx_ready;
  assign take_txd = txd_valid && txd_ready;
  assign take_timeout = can_issue && !chain_q && timeout_want &&
      (timeout_turn || !(take_open || take_abort || take_close || take_retire || take_eval ||
                         take_record || take_outcome || take_lane || take_rx || take_txd));
  assign issue = take_chain || take_timeout || take_open || take_abort || take_close ||
      take_retire || take_eval || take_record || take_outcome || take_lane || take_rx ||
      take_txd;

  always_comb begin
    issue_cmd = '0;
    if (take_chain) begin
      issue_cmd = r2_cmd;
      issue_cmd.pass = chain_pass;
      issue_cmd.step = chain_step;
      issue_cmd.slot = chain_slot;
      issue_cmd.fu_valid = 1'b0;
    end else if (take_timeout) begin
      issue_cmd.pass = PASS_SWEEP;
      issue_cmd.slot = timeout_slot;
    end else if (take_open) begin
      issue_cmd.pass = open_head.retry ? PASS_RESEND : PASS_OPEN;
      issue_cmd.session = open_head.session;
    end else if (take_abort) begin
      issue_cmd.pass = PASS_ABORT;
      issue_cmd.session = abort_session;
    end else if (take_close) begin
      issue_cmd.pass = PASS_CLOSE;
      issue_cmd.session = close_session;
    end else if (take_retire) begin
      issue_cmd.pass = PASS_RETIRE;
      issue_cmd.slot = retire_pick;
    end else if (take_eval) begin
      issue_cmd.pass = PASS_CHECK;
      issue_cmd.slot = eval_pick;
    end else if (take_record) begin
      issue_cmd.pass = PASS_RECORD;
      issue_cmd.slot = record_slot;
      issue_cmd.avg  = record_avg;
    end else if (take_outcome) begin
      issue_cmd.pass = PASS_OUTCOME;
      issue_cmd.slot = outcome_slot;
    end else if (take_lane) begin
      issue_cmd.pass = PASS_LANE;
      issue_cmd.rx = 1'b1;
      issue_cmd.event_kind = RXK_FRAME;
      issue_cmd.session = frame_session;
      issue_cmd.slot = frame_second;
      issue_cmd.token = frame_token;
      issue_cmd.tag = frame_tag;
    end else if (take_rx) begin
      issue_cmd.pass = (rx_event.kind == RXK_RESPONSE) ? PASS_EVENT : PASS_REPORT;
      issue_cmd.rx = 1'b1;
      issue_cmd.session = rx_event.session;
      issue_cmd.token = rx_event.token;
      issue_cmd.tag = rx_event.tag;
      issue_cmd.event_kind = rx_event.kind;
      issue_cmd.fu_valid = rx_event.fu_valid;
      issue_cmd.fu_token = rx_event.fu_token;
    end else begin
      issue_cmd.pass = (txd_event.kind == TXK_FRAME) ? PASS_EVENT : PASS_REPORT;
      issue_cmd.session = txd_event.session;
      issue_cmd.token = txd_event.token;
      issue_cmd.tag = txd_event.tag;
      issue_cmd.event_kind = {1'b0, txd_event.kind};
      issue_cmd.status = txd_event.status;
    end
  end

  // Track the host requests, the open in flight, the next pass and the MAC turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_busy <= 1'b0;
      close_busy <= 1'b0;
      open_busy <= 1'b0;
      favor_rx <= 1'b0;
      last_timeout <= 1'b0;
      chain_q <= 1'b0;
    end else begin
      if (issue && !take_chain) begin
        last_timeout <= take_timeout;
      end
      if (take_abort) begin
        abort_busy <= 1'b1;
      end else if (s2_abort_done) begin
        abort_busy <= 1'b0;
      end
      if (take_close) begin
        close_busy <= 1'b1;
      end else if (s2_close_done) begin
        close_busy <= 1'b0;
      end
      if (take_open) begin
        open_busy <= 1'b1;
      end else if (s2_open_done) begin
        open_busy <= 1'b0;
      end
      if (take_rx || take_lane) begin
        favor_rx <= 1'b0;
      end else if (take_txd) begin
        favor_rx <= 1'b1;
      end
      if (s2_act) begin
        chain_q <= s2_chain;
      end else if (take_chain) begin
        chain_q <= 1'b0;
      end
    end
  end

  // Keep what the next pass of the command changes, the rest stays in stage 1's command
  always_ff @(posedge clk) begin
    if (s2_act) begin
      chain_pass <= s2_chain_cmd.pass;
      chain_step <= s2_chain_cmd.step;
      chain_slot <= s2_chain_cmd.slot;
    end
  end

  // Hold a peer frame that found no free lane until its lane pass issues
  // An abort of the frame's session discards it in the abort's last pass, because the
  // scheduler may open the session again at once and the frame's lanes may then be reused.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      frame_wait <= 1'b0;
    end else if (s2_park) begin
      frame_wait <= 1'b1;
    end else if (take_lane || (s2_abort_done && frame_held)) begin
      frame_wait <= 1'b0;
    end
  end

  // Tell stage 2 which session and lanes the waiting frame holds
  assign frame_held = frame_wait && r2_cmd.session == frame_session;
  assign frame_hold = frame_wait ? frame_lanes : '0;

  always_ff @(posedge clk) begin
    if (s2_park) begin
      frame_session <= r2_cmd.session;
      frame_token <= r2_cmd.token;
      frame_tag <= r2_cmd.tag;
      frame_second <= s2_chain_cmd.slot;
      frame_lanes <= s2_park_lanes;
    end
  end

endmodule
