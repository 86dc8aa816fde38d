// MAC event matcher

module swr_matcher
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 256,
    parameter bit HAS_INITIATOR = 1,
    // Fewer slots only for proofs, the builds use all of them
    parameter int unsigned SLOTS = XCHG_SLOTS
) (
    input logic clk,
    input logic rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // enable and tick belong to the scheduler
    input xchg_cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    swr_vr_if.dst txdone,
    swr_vr_if.dst rx,
    swr_xchg_if.matcher xchg,
    swr_ftab_join_if.matcher ftab,
    swr_vr_if.src rec,
    input logic rec_accepted,
    swr_vr_if.src avg,
    input logic avg_floor_valid,
    input logic avg_floor_flag,
    output mtch_cnt_t counters,
    output logic sweep_busy
);

  localparam int unsigned SESSION_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int unsigned TABLE_FLOP_BITS = 512;
  localparam int unsigned TABLE_REGFILE_BITS = 4096;

  typedef ftab.join_op_e join_op_t;

  mac_txdone_t txd_event;
  mac_rx_t rx_event;
  /* verilator lint_off UNUSEDSIGNAL */  // detection flags are not recorded
  join_rsp_t rsp;
  /* verilator lint_on UNUSEDSIGNAL */

  mslot_t [XCHG_SLOTS-1:0] slot_q;
  mslot_t [XCHG_SLOTS-1:0] slot_d;
  logic [XCHG_SLOTS-1:0] refresh;
  logic [XCHG_SLOTS-1:0] refresh_report;
  logic [XCHG_SLOTS-1:0] eval_q;
  logic [XCHG_SLOTS-1:0] eval_d;
  slot_t expire_slot_q;
  logic expire_live;

  // Session table sweep after reset
  logic [SESSION_AW-1:0] init_addr;

  // Opens waiting for the table, one bit a slot, and retries applied at once
  logic open_push;
  logic open_burst;
  logic open_drop;
  logic open_pending;
  slot_t open_pick;
  logic open_pop;
  logic [XCHG_SLOTS-1:0] retry_hit;
  logic retry_found;
  slot_t retry_slot;
  logic [BURSTS-1:0] burst_free;
  burst_t alloc_burst;

  // Burst table
  mburst_t [BURSTS-1:0] burst_q;
  mburst_t [BURSTS-1:0] burst_table;
  logic [BURSTS-1:0] burst_open;
  logic [BURSTS-1:0] burst_retry;
  logic [BURSTS-1:0] burst_end;
  logic [BURSTS-1:0] burst_step;
  logic s2_burst_write;
  /* verilator lint_off UNUSEDSIGNAL */  // the open and the retry write the other fields
  mburst_t s2_burst;
  /* verilator lint_on UNUSEDSIGNAL */
  slot_t alloc_first;
  slot_t alloc_second;
  logic alloc_first_ok;
  logic alloc_second_ok;

  // Pipeline
  logic can_issue;
  logic issue;
  cmd_t issue_cmd;
  logic take_abort;
  logic take_close;
  logic take_eval;
  logic take_rx;
  logic take_txd;
  logic favor_rx;
  slot_t eval_pick;
  logic abort_busy;
  logic close_busy;
  logic r1_valid;
  logic r1_fresh;
  cmd_t r1_cmd;
  entry_t r1_entry;
  entry_t r1_word;
  logic r2_valid;
  logic [1:0] r2_phase;
  cmd_t r2_cmd;
  entry_t r2_entry;
  entry_t s2_entry;
  logic s2_stall;
  logic [1:0] s2_next_phase;
  logic s2_write;
  slot_t s2_target;
  claim_op_t s2_tx_op;
  claim_op_t s2_rx_op;
  logic [XCHG_SLOTS-1:0] s2_target_hot;
  slot_write_t s2_put;
  /* verilator lint_off UNUSEDSIGNAL */  // allocation and delivery fields are not written
  mslot_t s2_slot;
  /* verilator lint_on UNUSEDSIGNAL */
  logic s2_refresh;
  logic s2_eval;
  logic s2_fu;
  logic s2_done;
  logic s2_abort_done;
  logic s2_close_done;
  bump_t bump;
  logic answer_unmatched;
  mslot_t [XCHG_SLOTS-1:0] slot_pre;
  logic [XCHG_SLOTS-1:0] eval_pre;

  // Join answers and follow-ups through the slot data port
  logic rsp_take;
  logic locked_tx;
  logic locked_rx;
  logic sent_tx;
  logic sent_rx;
  logic tx_hit;
  logic rx_hit;
  logic tx_join;
  logic rx_join;
  logic fu_busy;
  logic rx_blocked;
  logic follow_step;
  logic seq_hold;
  logic seq_write;
  logic data_hold;
  logic data_written;
  slot_t data_written_slot;
  logic data_re;
  logic [DATA_AW-1:0] data_raddr;
  logic [DATA_W-1:0] data_rdata;

  // RAM port
  logic ram_en;
  logic ram_we;
  logic [SESSION_AW-1:0] ram_addr;
  logic [ENTRY_W-1:0] ram_wdata;
  logic [ENTRY_W-1:0] ram_rdata;

  // Emitter links
  logic [XCHG_SLOTS-1:0] rec_done;
  logic [XCHG_SLOTS-1:0] acc_done;
  logic [XCHG_SLOTS-1:0] avg_done;
  logic [XCHG_SLOTS-1:0] out_done;
  logic [XCHG_SLOTS-1:0] picked_tx;
  logic [XCHG_SLOTS-1:0] picked_rx;
  logic req_done;
  logic req_is_tx;
  logic [1:0] req_bits;
  join_op_t req_op;
  join_op_t op_cancel;
  xchg_rec_t rec_record;
  avg_xchg_t avg_value;

  // Retirement
  logic [XCHG_SLOTS-1:0] retire_want;
  logic retire;
  slot_t retire_slot;

  assign txd_event = txdone.data;
  assign rx_event  = rx.data;
  assign rsp       = ftab.rsp;

  function automatic slot_t lowest(logic [XCHG_SLOTS-1:0] vector);
    slot_t index;
    index = '0;
    for (int i = XCHG_SLOTS - 1; i >= 0; i--) begin
      if (vector[i]) begin
        index = SLOT_W'(i);
      end
    end
    return index;
  endfunction

  // Clear the session table after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      init_addr  <= '0;
    end else if (sweep_busy) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == SESSION_AW'(NUM_SESSIONS - 1)) begin
        sweep_busy <= 1'b0;
      end
    end
  end

  // Allocate slots for opens
  always_comb begin
    logic [XCHG_SLOTS-1:0] free;
    logic [XCHG_SLOTS-1:0] rest;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      free[i] = !slot_q[i].busy && i < SLOTS;
    end
    alloc_first = lowest(free);
    alloc_first_ok = |free;
    rest = free;
    rest[alloc_first] = 1'b0;
    alloc_second = lowest(rest);
    alloc_second_ok = |rest;
  end

  // Take or drop an open
  always_comb begin
    logic [XCHG_SLOTS-1:0] opening;
    open_burst = xchg.open_role == ROLE_INITIATOR;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      retry_hit[i] = slot_q[i].busy && slot_q[i].xstate == XS_RETRY &&
          slot_q[i].session == xchg.open_session;
      opening[i] = slot_q[i].opening;
    end
    retry_found = |retry_hit;
    retry_slot = lowest(retry_hit);
    for (int k = 0; k < BURSTS; k++) begin
      burst_free[k] = !burst_q[k].used;
    end
    alloc_burst = BURST_W'(lowest(XCHG_SLOTS'(burst_free)));
    open_drop = 1'b0;
    if (xchg.open_valid) begin
      if (xchg.open_retry) begin
        open_drop = !retry_found;
      end else if (open_burst) begin
        open_drop = !HAS_INITIATOR || !alloc_second_ok || !(|burst_free);
      end else begin
        open_drop = !alloc_first_ok;
      end
    end
    open_push = xchg.open_valid && !xchg.open_retry && !open_drop;
    open_pending = |opening;
    open_pick = lowest(opening);
  end

  // Pick one command per free pipeline
  // Every port is closed while reset is asserted, before the first edge clears the state
  assign can_issue = rst_n && !sweep_busy && !r2_valid;
  assign eval_pick = lowest(eval_q);
  assign open_pop = can_issue && open_pending;
  // An open in the same cycle as the abort or close reaches the table first
  assign take_abort = can_issue && !open_pending && !xchg.open_valid && xchg.abort_valid &&
      !abort_busy;
  assign take_close = can_issue && !open_pending && !xchg.open_valid && !take_abort &&
      xchg.close_valid && !close_busy;

  always_comb begin
    logic internal;
    internal = open_pending || (xchg.abort_valid && !abort_busy) ||
        (xchg.close_valid && !close_busy);
    take_eval = can_issue && !internal && |eval_q;
    rx_blocked = fu_busy && rx_event.fu_valid;
    rx.ready = can_issue && !internal && !(|eval_q) && !rx_blocked &&
        (!txdone.valid || favor_rx);
    txdone.ready = can_issue && !internal && !(|eval_q) &&
        (!rx.valid || rx_blocked || !favor_rx);
  end

  assign take_rx = rx.valid && rx.ready;
  assign take_txd = txdone.valid && txdone.ready;
  assign issue = open_pop || take_abort || take_close || take_eval || take_rx || take_txd;

  always_comb begin
    issue_cmd = '0;
    if (open_pop) begin
      issue_cmd.kind = CMD_OPEN;
      issue_cmd.session = slot_q[open_pick].session;
      issue_cmd.slot = open_pick;
      issue_cmd.burst = slot_q[open_pick].request;
      issue_cmd.bidx = slot_q[open_pick].burst;
    end else if (take_abort) begin
      issue_cmd.kind = CMD_ABORT;
      issue_cmd.session = xchg.abort_session;
    end else if (take_close) begin
      issue_cmd.kind = CMD_CLOSE;
      issue_cmd.session = xchg.close_session;
    end else if (take_eval) begin
      issue_cmd.kind = CMD_EVAL;
      issue_cmd.session = slot_q[eval_pick].session;
      issue_cmd.slot = eval_pick;
    end else if (take_rx) begin
      issue_cmd.kind = CMD_RX;
      issue_cmd.session = rx_event.session;
      issue_cmd.token = rx_event.token;
      issue_cmd.tag = rx_event.tag;
      issue_cmd.event_kind = rx_event.kind;
      issue_cmd.fu_valid = rx_event.fu_valid;
      issue_cmd.fu_token = rx_event.fu_token;
    end else begin
      issue_cmd.kind = CMD_TXD;
      issue_cmd.session = txd_event.session;
      issue_cmd.token = txd_event.token;
      issue_cmd.tag = txd_event.tag;
      issue_cmd.event_kind = {1'b0, txd_event.kind};
      issue_cmd.status = txd_event.status;
    end
  end

  // Track the host requests and the MAC turn
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      abort_busy <= 1'b0;
      close_busy <= 1'b0;
      favor_rx   <= 1'b0;
    end else begin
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
      if (take_rx) begin
        favor_rx <= 1'b0;
      end else if (take_txd) begin
        favor_rx <= 1'b1;
      end
    end
  end

  assign xchg.abort_ready = rst_n && s2_abort_done;
  assign xchg.close_ready = rst_n && s2_close_done;

  // Session table
  assign ram_en = sweep_busy || issue || r2_valid;
  assign ram_we = sweep_busy || r2_valid;
  always_comb begin
    if (sweep_busy) begin
      ram_addr  = init_addr;
      ram_wdata = '0;
    end else if (r2_valid) begin
      ram_addr  = SESSION_AW'(r2_cmd.session);
      ram_wdata = s2_entry;
    end else begin
      ram_addr  = SESSION_AW'(issue_cmd.session);
      ram_wdata = '0;
    end
  end

  // Keep a table of 513 to 4,096 bits in a register file, which the one-port wrapper would
  // leave in flops. Stage 0 reads only while nothing writes, so one address serves both ports.
  if (NUM_SESSIONS * ENTRY_W > TABLE_FLOP_BITS && NUM_SESSIONS * ENTRY_W <= TABLE_REGFILE_BITS)
  begin : g_table_regfile
    swr_ram_1r1w #(
        .DEPTH(NUM_SESSIONS),
        .WIDTH(ENTRY_W),
        .MACRO(1'b1)
    ) u_table (
        .clk  (clk),
        .re   (ram_en && !ram_we),
        .raddr(ram_addr),
        .rdata(ram_rdata),
        .we   (ram_we),
        .waddr(ram_addr),
        .wdata(ram_wdata)
    );
  end else begin : g_table_sp
    swr_ram_sp #(
        .DEPTH(NUM_SESSIONS),
        .WIDTH(ENTRY_W)
    ) u_table (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(ram_rdata)
    );
  end

  // Take the word written by stage 2 for the same session
  always_comb begin
    r1_word = r1_fresh ? entry_t'(ram_rdata) : r1_entry;
    if (r2_valid && r2_cmd.session == r1_cmd.session) begin
      r1_word = s2_entry;
    end
  end

  assign s2_done = r2_valid && !s2_stall;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      r1_valid <= 1'b0;
      r1_fresh <= 1'b0;
      r2_valid <= 1'b0;
      r2_phase <= '0;
    end else begin
      if (issue) begin
        r1_valid <= 1'b1;
        r1_fresh <= 1'b1;
      end else if (r1_valid && (!r2_valid || s2_done)) begin
        r1_valid <= 1'b0;
      end else begin
        r1_fresh <= 1'b0;
      end
      if (r2_valid && s2_stall) begin
        r2_phase <= s2_next_phase;
      end else begin
        r2_valid <= r1_valid;
        r2_phase <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (issue) begin
      r1_cmd <= issue_cmd;
    end
    r1_entry <= r1_word;
    if (r2_valid && s2_stall) begin
      r2_entry <= s2_entry;
    end else begin
      r2_cmd   <= r1_cmd;
      r2_entry <= r1_word;
    end
  end

  swr_matcher_sweep u_sweep (
      .clk           (clk),
      .rst_n         (rst_n),
      .xchg_timeout  (cfg.xchg_timeout),
      .report_timeout(cfg.report_timeout),
      .slot_q        (slot_q),
      .refresh       (refresh),
      .refresh_report(refresh_report),
      .expire        (expire_live),
      .expire_slot   (expire_slot_q)
  );

  // Find the claim a join answer belongs to
  // An answer shown before its claim was taken belongs to an older claim, such as the late
  // answer of a cancelled claim with the same tag, so it neither joins nor voids the claim.
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // only the claim fields are read
    mslot_t answered;
    /* verilator lint_on UNUSEDSIGNAL */
    answered = slot_q[rsp.slot];
    locked_tx = (ftab.req_valid && req_is_tx && ftab.req_slot == rsp.slot) || picked_tx[rsp.slot];
    locked_rx = (ftab.req_valid && !req_is_tx && ftab.req_slot == rsp.slot) ||
        picked_rx[rsp.slot];
    sent_tx = !(ftab.req_valid && req_is_tx && ftab.req_slot == rsp.slot && req_op != op_cancel) &&
        !answered.tx.early;
    sent_rx = !(ftab.req_valid && !req_is_tx && ftab.req_slot == rsp.slot && req_op != op_cancel) &&
        !answered.rx.early;
    tx_hit = answered.tx.tag == rsp.tag && sent_tx &&
        (answered.tx.state == CL_OUT || answered.tx.state == CL_CANCEL);
    rx_hit = answered.rx.tag == rsp.tag && sent_rx &&
        (answered.rx.state == CL_OUT || answered.rx.state == CL_CANCEL);
    tx_join = tx_hit && answered.tx.state == CL_OUT && answered.xstate != XS_END;
    rx_join = !tx_hit && rx_hit && answered.rx.state == CL_OUT && answered.xstate != XS_END;
  end

  // Slot updates ahead of stage 2
  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */  // only the claim fields are read
    mslot_t target;
    /* verilator lint_on UNUSEDSIGNAL */

    slot_pre = slot_q;
    eval_pre = '0;
    answer_unmatched = 1'b0;

    // Mark the slot found expired a cycle ago
    if (expire_live) begin
      slot_pre[expire_slot_q].expired = 1'b1;
      eval_pre[expire_slot_q] = 1'b1;
    end

    // Move claims picked and sent by the request port
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (picked_tx[i] && slot_q[i].tx.state == CL_REQ) begin
        slot_pre[i].tx.state = CL_OUT;
      end
      if (picked_rx[i] && slot_q[i].rx.state == CL_REQ) begin
        slot_pre[i].rx.state = CL_OUT;
      end
    end
    if (req_done && req_op == op_cancel) begin
      if (req_is_tx) begin
        slot_pre[ftab.req_slot].tx.state = CL_NONE;
      end else begin
        release_rx(ftab.req_slot);
      end
    end

    // Mark a claim taken while an answer waits, until an answer is taken
    if (rsp_take) begin
      for (int i = 0; i < XCHG_SLOTS; i++) begin
        slot_pre[i].tx.early = 1'b0;
        slot_pre[i].rx.early = 1'b0;
      end
    end
    if (req_done && req_op != op_cancel) begin
      if (req_is_tx) begin
        slot_pre[ftab.req_slot].tx.early = ftab.rsp_valid && !rsp_take;
      end else begin
        slot_pre[ftab.req_slot].rx.early = ftab.rsp_valid && !rsp_take;
      end
    end

    // Take join answers, keeping the epoch of the first join to compare at the second
    target = slot_q[rsp.slot];
    if (rsp_take) begin
      if (tx_hit) begin
        if (target.tx.state == CL_OUT || !locked_tx) begin
          slot_pre[rsp.slot].tx.state = CL_NONE;
        end
        if (tx_join) begin
          slot_pre[rsp.slot].tx.joined = 1'b1;
          slot_pre[rsp.slot].tx.ok = rsp.status == MEAS_TX;
          if (target.rx.joined) begin
            slot_pre[rsp.slot].step = target.epoch != rsp.epoch;
          end else begin
            slot_pre[rsp.slot].epoch = rsp.epoch;
            slot_pre[rsp.slot].step  = 1'b0;
          end
          eval_pre[rsp.slot] = 1'b1;
        end
      end else if (rx_hit) begin
        if (target.rx.state == CL_OUT) begin
          slot_pre[rsp.slot].rx.state = CL_NONE;
        end else if (!locked_rx) begin
          release_rx(rsp.slot);
        end
        if (rx_join) begin
          slot_pre[rsp.slot].rx.joined = 1'b1;
          slot_pre[rsp.slot].rx.ok = rsp.status == MEAS_DONE;
          if (target.tx.joined) begin
            slot_pre[rsp.slot].step = target.epoch != rsp.epoch;
          end else begin
            slot_pre[rsp.slot].epoch = rsp.epoch;
            slot_pre[rsp.slot].step  = 1'b0;
          end
          eval_pre[rsp.slot] = 1'b1;
        end
      end else begin
        answer_unmatched = 1'b1;
      end
    end

    // Re-target the slot waiting for this retry
    if (xchg.open_valid && xchg.open_retry && retry_found) begin
      slot_pre[retry_slot].xstate = XS_WAIT;
      slot_pre[retry_slot].token = xchg.open_token;
      slot_pre[retry_slot].can_retry = xchg.open_retries_left != '0;
      slot_pre[retry_slot].retries = slot_q[retry_slot].retries + 1'b1;
      slot_pre[retry_slot].txd_seen = 1'b0;
      slot_pre[retry_slot].rx_seen = 1'b0;
      slot_pre[retry_slot].tx.joined = 1'b0;
      slot_pre[retry_slot].rx.joined = 1'b0;
      slot_pre[retry_slot].expired = 1'b0;
    end

    // Hand the lowest waiting open to the pipeline
    if (open_pop) begin
      slot_pre[open_pick].opening = 1'b0;
    end

    // Clear what the ports delivered
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (rec_done[i]) begin
        slot_pre[i].rec_pend = 1'b0;
        slot_pre[i].acc_pend = HAS_INITIATOR && needs_avg(slot_q[i]);
        slot_pre[i].avg_pend = 1'b0;
      end
      if (acc_done[i]) begin
        slot_pre[i].acc_pend = 1'b0;
      end
      if (avg_done[i]) begin
        slot_pre[i].avg_pend = 1'b1;
      end
      if (out_done[i]) begin
        slot_pre[i].out_pend = 1'b0;
      end
    end
  end

  // End an RX cancel, letting a claim held behind it go next
  function automatic void release_rx(slot_t index);
    if (slot_q[index].rx_held) begin
      slot_pre[index].rx.state = CL_REQ;
      slot_pre[index].rx.tag = slot_q[index].rx_held_tag;
      slot_pre[index].rx_held = 1'b0;
    end else begin
      slot_pre[index].rx.state = CL_NONE;
    end
  endfunction

  swr_matcher_exec #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_exec (
      .valid     (r2_valid),
      .phase     (r2_phase),
      .command_in(r2_cmd),
      .entry_in  (r2_entry),
      .slot_q    (slot_q),
      .burst_in  (burst_q[r2_entry.bidx]),
      .burst_write(s2_burst_write),
      .burst_out (s2_burst),
      .write     (s2_write),
      .target    (s2_target),
      .target_hot(s2_target_hot),
      .slot_write(s2_put),
      .slot_out  (s2_slot),
      .tx_op     (s2_tx_op),
      .rx_op     (s2_rx_op),

      .refresh   (s2_refresh),
      .eval_set  (s2_eval),
      .fu_write  (s2_fu),
      .entry_out (s2_entry),
      .bump      (bump),
      .stall     (s2_stall),
      .next_phase(s2_next_phase),
      .abort_done(s2_abort_done),
      .close_done(s2_close_done)
  );

  // Slot updates after stage 2
  always_comb begin
    slot_d = slot_pre;
    eval_d = eval_q;
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      if (s2_write && s2_target_hot[i]) begin
        write_stage2(SLOT_W'(i));
      end
    end
    if (take_eval) begin
      eval_d[eval_pick] = 1'b0;
    end
    eval_d = eval_d | eval_pre;
    eval_d = eval_d | ({XCHG_SLOTS{s2_eval}} & s2_target_hot);

    // Retire one finished slot
    for (int i = 0; i < XCHG_SLOTS; i++) begin
      retire_want[i] = slot_q[i].busy && slot_q[i].xstate == XS_END && !slot_q[i].rec_pend &&
          !slot_q[i].acc_pend && !slot_q[i].avg_pend && !slot_q[i].out_pend &&
          slot_q[i].tx.state == CL_NONE && slot_q[i].rx.state == CL_NONE;
    end
    retire = |retire_want;
    retire_slot = lowest(retire_want);
    if (retire) begin
      if (slot_q[retire_slot].finish) begin
        release_slot(retire_slot);
        release_slot(slot_q[retire_slot].partner);
      end else if (slot_q[retire_slot].member) begin
        clear_exchange(retire_slot);
        eval_d[slot_q[retire_slot].primary?retire_slot : slot_q[retire_slot].partner] = 1'b1;
      end else begin
        release_slot(retire_slot);
      end
    end

    // Allocate the slots of a new open
    // A free slot has no claim, nothing to deliver and no finish, so only the fields
    // below are set
    if (open_push) begin
      slot_d[alloc_first].busy = 1'b1;
      slot_d[alloc_first].opening = 1'b1;
      slot_d[alloc_first].xstate = XS_WAIT;
      slot_d[alloc_first].request = 1'b0;
      slot_d[alloc_first].primary = 1'b0;
      slot_d[alloc_first].member = 1'b0;
      slot_d[alloc_first].retries = '0;
      slot_d[alloc_first].txd_seen = 1'b0;
      slot_d[alloc_first].rx_seen = 1'b0;
      slot_d[alloc_first].report_seen = 1'b0;
      slot_d[alloc_first].local_done = 1'b0;
      slot_d[alloc_first].tx.joined = 1'b0;
      slot_d[alloc_first].rx.joined = 1'b0;
      slot_d[alloc_first].expired = 1'b0;
      slot_d[alloc_first].session = xchg.open_session;
      slot_d[alloc_first].gen = xchg.open_gen;
      slot_d[alloc_first].role = xchg.open_role;
      slot_d[alloc_first].token = xchg.open_token;
      slot_d[alloc_first].can_retry = xchg.open_retries_left != '0;
      if (open_burst) begin
        slot_d[alloc_first].request = 1'b1;
        slot_d[alloc_first].primary = 1'b1;
        slot_d[alloc_first].member = 1'b1;
        slot_d[alloc_first].partner = alloc_second;
        slot_d[alloc_first].burst = alloc_burst;
        slot_d[alloc_second].busy = 1'b1;
        slot_d[alloc_second].request = 1'b0;
        slot_d[alloc_second].member = 1'b1;
        slot_d[alloc_second].partner = alloc_first;
        slot_d[alloc_second].burst = alloc_burst;
        slot_d[alloc_second].session = xchg.open_session;
        slot_d[alloc_second].gen = xchg.open_gen;
        slot_d[alloc_second].role = ROLE_INITIATOR;
      end
    end
  end

  // Apply a claim change to the slot's own state, which keeps the choice of the slot
  // off this path
  function automatic claim_e claim_after(claim_op_t op, claim_e own);
    case (op)
      CLAIM_ASK:    return CL_REQ;
      CLAIM_CANCEL: return cancel_claim(own);
      CLAIM_CLEAR:  return CL_NONE;
      default:      return own;
    endcase
  endfunction

  // Write the fields a stage-2 step changes
  // An RX claim asked while the slot's cancel still waits is held behind it, because the
  // frame table must drop the old claim before it sees the new one.
  function automatic void write_stage2(slot_t index);
    logic rx_behind;
    rx_behind = s2_rx_op == CLAIM_ASK && slot_pre[index].rx.state == CL_CANCEL;
    if (s2_put.xstate) begin
      slot_d[index].xstate = s2_slot.xstate;
    end
    if (s2_put.request) begin
      slot_d[index].request = s2_slot.request;
    end
    if (s2_put.status) begin
      slot_d[index].status = s2_slot.status;
    end
    if (s2_put.gen) begin
      slot_d[index].gen = s2_slot.gen;
    end
    if (s2_put.role) begin
      slot_d[index].role = s2_slot.role;
    end
    if (s2_put.token) begin
      slot_d[index].token = s2_slot.token;
    end
    if (s2_put.retries) begin
      slot_d[index].retries = s2_slot.retries;
    end
    if (s2_put.txd_seen) begin
      slot_d[index].txd_seen = s2_slot.txd_seen;
    end
    if (s2_put.rx_seen) begin
      slot_d[index].rx_seen = s2_slot.rx_seen;
    end
    if (s2_put.report_seen) begin
      slot_d[index].report_seen = s2_slot.report_seen;
    end
    if (s2_put.local_done) begin
      slot_d[index].local_done = s2_slot.local_done;
    end
    if (s2_put.tx_tag) begin
      slot_d[index].tx.tag = s2_slot.tx.tag;
    end
    if (s2_put.tx_joined) begin
      slot_d[index].tx.joined = s2_slot.tx.joined;
    end
    if (s2_put.tx_ok) begin
      slot_d[index].tx.ok = s2_slot.tx.ok;
    end
    if (s2_put.rx_tag && !rx_behind) begin
      slot_d[index].rx.tag = s2_slot.rx.tag;
    end
    if (s2_put.rx_tag) begin
      slot_d[index].rx_held_tag = s2_slot.rx.tag;
    end
    if (s2_put.rx_joined) begin
      slot_d[index].rx.joined = s2_slot.rx.joined;
    end
    if (s2_put.rx_ok) begin
      slot_d[index].rx.ok = s2_slot.rx.ok;
    end
    if (s2_put.expired) begin
      slot_d[index].expired = s2_slot.expired;
    end
    if (s2_put.rec_pend) begin
      slot_d[index].rec_pend = s2_slot.rec_pend;
    end
    if (s2_put.out_pend) begin
      slot_d[index].out_pend = s2_slot.out_pend;
    end
    if (s2_put.finish) begin
      slot_d[index].finish = s2_slot.finish;
    end
    slot_d[index].tx.state = claim_after(s2_tx_op, slot_pre[index].tx.state);
    slot_d[index].rx.state = rx_behind ? CL_CANCEL : claim_after(s2_rx_op, slot_pre[index].rx.state);
    if (s2_rx_op != CLAIM_KEEP) begin
      slot_d[index].rx_held = rx_behind;
    end
  endfunction

  // Free a slot, leaving its other fields for the next open to set
  function automatic void release_slot(slot_t index);
    slot_d[index].busy = 1'b0;
    slot_d[index].xstate = XS_FREE;
    slot_d[index].member = 1'b0;
    slot_d[index].primary = 1'b0;
    slot_d[index].finish = 1'b0;
  endfunction

  function automatic void clear_exchange(slot_t index);
    slot_d[index].xstate = XS_FREE;
    slot_d[index].status = XST_COMPLETE;
    slot_d[index].tx = '0;
    slot_d[index].rx = '0;
    slot_d[index].rx_held = 1'b0;
    slot_d[index].report_seen = 1'b0;
    slot_d[index].local_done = 1'b0;
    slot_d[index].expired = 1'b0;
  endfunction

  // Stamp a slot opened or moved this cycle
  always_comb begin
    refresh = {XCHG_SLOTS{s2_refresh}} & s2_target_hot;
    // Only a slot check stamps a slot into the report state
    refresh_report = (r2_cmd.kind == CMD_EVAL) ? refresh : '0;
    if (open_push) begin
      refresh[alloc_first] = 1'b1;
    end
    if (xchg.open_valid && xchg.open_retry && retry_found) begin
      refresh[retry_slot] = 1'b1;
    end
  end

  // Hold follow-up stamps from issue until stage 2 has placed them
  assign follow_step = r2_valid && r2_cmd.kind == CMD_RX && r2_cmd.fu_valid && r2_phase == 2'd0;

  // A responder open writes its burst_seq into the slot's TX word
  assign seq_hold  = xchg.open_valid && !xchg.open_retry && xchg.open_role == ROLE_RESPONDER;
  assign seq_write = open_push && !open_burst;

  swr_matcher_data u_data (
      .clk          (clk),
      .rst_n        (rst_n),
      .seq_hold     (seq_hold),
      .seq_write    (seq_write),
      .seq_slot     (alloc_first),
      .seq_value    (xchg.open_burst_seq),
      .follow_take  (take_rx && rx_event.fu_valid),
      .follow_ta    (rx_event.fu_ta),
      .follow_tb    (rx_event.fu_tb),
      .follow_step  (follow_step),
      .follow_hit   (s2_fu),
      .follow_slot  (s2_target),
      .follow_busy  (fu_busy),
      .rsp_valid    (ftab.rsp_valid),
      .rsp          (rsp),
      .tx_join      (tx_join),
      .rx_join      (rx_join),
      .rsp_ready    (ftab.rsp_ready),
      .rsp_take     (rsp_take),
      .data_hold    (data_hold),
      .written      (data_written),
      .written_slot (data_written_slot),
      .re           (data_re),
      .raddr        (data_raddr),
      .rdata        (data_rdata)
  );

  // Reset only the flags and states of the slots
  // Session, tokens, tags, epoch and links are written by the open, the lane or the join
  // that makes them valid, and nothing reads them before that.
  always_ff @(posedge clk) begin
    slot_q  <= slot_d;
    for (int i = SLOTS; i < XCHG_SLOTS; i++) begin
      slot_q[i] <= '0;
    end
    if (!rst_n) begin
      for (int i = 0; i < XCHG_SLOTS; i++) begin
        slot_q[i].busy <= 1'b0;
        slot_q[i].opening <= 1'b0;
        slot_q[i].primary <= 1'b0;
        slot_q[i].member <= 1'b0;
        slot_q[i].xstate <= XS_FREE;
        slot_q[i].request <= 1'b0;
        slot_q[i].txd_seen <= 1'b0;
        slot_q[i].rx_seen <= 1'b0;
        slot_q[i].report_seen <= 1'b0;
        slot_q[i].local_done <= 1'b0;
        slot_q[i].tx.state <= CL_NONE;
        slot_q[i].tx.early <= 1'b0;
        slot_q[i].tx.joined <= 1'b0;
        slot_q[i].rx.state <= CL_NONE;
        slot_q[i].rx.early <= 1'b0;
        slot_q[i].rx.joined <= 1'b0;
        slot_q[i].rx_held <= 1'b0;
        slot_q[i].expired <= 1'b0;
        slot_q[i].rec_pend <= 1'b0;
        slot_q[i].acc_pend <= 1'b0;
        slot_q[i].avg_pend <= 1'b0;
        slot_q[i].out_pend <= 1'b0;
        slot_q[i].finish <= 1'b0;
      end
    end
  end

  // Find the burst entries written this cycle
  // Stage 2 writes back the entry its word names, and changes only the fields of the
  // burst's progress. An open writes a free entry whole and goes last.
  always_comb begin
    for (int k = 0; k < BURSTS; k++) begin
      burst_open[k] = open_push && open_burst && alloc_burst == BURST_W'(k);
      burst_retry[k] = xchg.open_valid && xchg.open_retry && retry_found &&
          slot_q[retry_slot].request && slot_q[retry_slot].burst == BURST_W'(k);
      burst_end[k] = retire && slot_q[retire_slot].finish &&
          slot_q[retire_slot].burst == BURST_W'(k);
      burst_step[k] = s2_burst_write && r2_entry.bidx == BURST_W'(k);
    end
  end

  // Read the burst table, which a build without the initiator role never fills
  assign burst_q = HAS_INITIATOR ? burst_table : '0;

  // Write each group of burst fields under its own enable
  always_ff @(posedge clk) begin
    for (int k = 0; k < BURSTS; k++) begin
      if (burst_open[k]) begin
        burst_table[k].limit <= xchg.open_exchanges;
        burst_table[k].avg <= xchg.open_avg_slot;
        burst_table[k].burst_seq <= xchg.open_burst_seq;
      end
      if (burst_open[k] || burst_retry[k]) begin
        burst_table[k].token <= xchg.open_token;
      end
      if (burst_open[k]) begin
        burst_table[k].count <= '0;
        burst_table[k].newest <= '0;
        burst_table[k].ack_token <= '0;
        burst_table[k].ack_tag <= '0;
      end else if (burst_step[k]) begin
        burst_table[k].count <= s2_burst.count;
        burst_table[k].newest <= s2_burst.newest;
        burst_table[k].ack_token <= s2_burst.ack_token;
        burst_table[k].ack_tag <= s2_burst.ack_tag;
      end

      if (!rst_n) begin
        burst_table[k].used <= 1'b0;
      end else if (burst_open[k]) begin
        burst_table[k].used <= 1'b1;
      end else if (burst_end[k]) begin
        burst_table[k].used <= 1'b0;
      end
      if (!rst_n || burst_open[k]) begin
        burst_table[k].live <= 1'b0;
        burst_table[k].closed <= 1'b0;
        burst_table[k].aborted <= 1'b0;
        burst_table[k].ack_valid <= 1'b0;
      end else if (burst_step[k]) begin
        burst_table[k].live <= s2_burst.live;
        burst_table[k].closed <= s2_burst.closed;
        burst_table[k].aborted <= s2_burst.aborted;
        burst_table[k].ack_valid <= s2_burst.ack_valid;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      eval_q <= '0;
    end else begin
      eval_q <= eval_d;
    end
  end

  // Return credits
  assign xchg.credit_valid = rst_n && retire &&
      (slot_q[retire_slot].finish || !slot_q[retire_slot].member);
  assign xchg.credit_count = (retire && slot_q[retire_slot].finish) ? 2'd2 :
      (retire && !slot_q[retire_slot].member) ? 2'd1 : 2'd0;

  // Count discards and errors
  function automatic logic [15:0] saturate(logic [15:0] value, logic [1:0] step);
    logic [16:0] sum;
    sum = {1'b0, value} + 17'(step);
    return sum[16] ? 16'hffff : sum[15:0];
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      counters <= '0;
    end else begin
      counters.duplicate <= saturate(counters.duplicate, {1'b0, bump.duplicate});
      counters.stale <= saturate(counters.stale, {1'b0, bump.stale});
      counters.out_of_order <= saturate(counters.out_of_order, {1'b0, bump.newer});
      counters.no_burst <= saturate(counters.no_burst, {1'b0, bump.no_burst});
      counters.join_unmatched <= saturate(counters.join_unmatched, {1'b0, answer_unmatched});
      counters.protocol <= saturate(
          counters.protocol, 2'(bump.protocol) + 2'(xchg.open_valid && open_drop)
      );
    end
  end

  swr_matcher_emit #(
      .HAS_INITIATOR(HAS_INITIATOR)
  ) u_emit (
      .clk         (clk),
      .rst_n       (rst_n),
      .slots       (slot_q),
      .bursts      (burst_q),
      .data_hold   (data_hold),
      .data_written(data_written),
      .data_written_slot(data_written_slot),
      .data_re     (data_re),
      .data_raddr  (data_raddr),
      .data_rdata  (data_rdata),
      .rec_valid   (rec.valid),
      .rec_ready   (rec.ready),
      .rec_data    (rec_record),
      .rec_accepted(rec_accepted),
      .rec_done    (rec_done),
      .acc_done    (acc_done),
      .avg_valid   (avg.valid),
      .avg_ready   (avg.ready),
      .avg_data    (avg_value),
      .avg_done    (avg_done),
      .floor_valid (avg_floor_valid),
      .floor_flag  (avg_floor_flag),
      .out_valid   (xchg.out_valid),
      .out_ready   (xchg.out_ready),
      .out_session (xchg.out_session),
      .out_gen     (xchg.out_gen),
      .out_token   (xchg.out_token),
      .out_kind    (xchg.out_kind),
      .out_fu_valid(xchg.out_fu_valid),
      .out_fu_t1   (xchg.out_fu_t1),
      .out_fu_t4   (xchg.out_fu_t4),
      .out_done    (out_done),
      .req_valid   (ftab.req_valid),
      .req_ready   (ftab.req_ready),
      .req_op      (req_bits),
      .req_tag     (ftab.req_tag),
      .req_slot    (ftab.req_slot),
      .picked_tx   (picked_tx),
      .picked_rx   (picked_rx),
      .req_done    (req_done),
      .req_is_tx   (req_is_tx)
  );

  // Take the cancel opcode from the port's enum, whose last member it is
  assign op_cancel = req_op.last();
  assign req_op = join_op_t'(req_bits);
  assign ftab.req_op = req_op;
  assign rec.data = rec_record;
  assign avg.data = avg_value;

endmodule
