// RTT and burst averaging

module swr_rtt_avg
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    localparam int unsigned SLOT_IDX_W = $clog2(AVG_SLOTS)
) (
    input logic     clk,
    input logic     rst_n,
    input avg_cfg_t cfg,

    input  logic                  avg_claim_valid,
    output logic                  avg_claim_ready,
    output logic [SLOT_IDX_W-1:0] avg_claim_slot,
    input  logic                  avg_free_valid,
    input  logic [SLOT_IDX_W-1:0] avg_free_slot,

    swr_xchg_if.mon     xchg,
    swr_vr_if.dst       xchg_in,
    swr_arith_if.client div,
    swr_arith_if.client mult,
    swr_vr_if.src       summary,

    output logic floor_valid,
    output logic floor_flag,

    output avg_cnt_evt_t cnt_event
);

  localparam int unsigned INDEX_W = $clog2(AVG_DEPTH);
  localparam int unsigned COUNT_W = 6;
  localparam int unsigned RTT_W = 24;
  localparam int unsigned RAM_W = 32;
  localparam int unsigned PENDING_W = SLOT_IDX_W + 2;
  localparam int unsigned MULT_AW = 56;
  localparam int unsigned MULT_BW = 48;
  localparam int unsigned DIV_AW = 48;
  localparam int unsigned DIV_BW = 32;

  // A live burst is opened until its first outcome, and a waiting burst remembers an abort
  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_CLAIMED,
    SLOT_OPENED,
    SLOT_LIVE,
    SLOT_DRAIN,
    SLOT_WAIT,
    SLOT_WAIT_ABORTED,
    SLOT_CLOSING
  } slot_state_e;

  typedef struct packed {
    slot_state_e state;
    session_t session;
    gen_t gen;
    logic [15:0] burst_seq;
    logic [COUNT_W-1:0] stored;
    logic [COUNT_W-1:0] dropped;
    logic [COUNT_W-1:0] flagged;
    logic [2:0] causes;
  } burst_slot_t;

  burst_slot_t slot_q[AVG_SLOTS];
  burst_slot_t slot_d[AVG_SLOTS];
  logic [PENDING_W-1:0] finish_pending;
  logic [SLOT_IDX_W-1:0] close_next;

  function automatic logic [COUNT_W-1:0] bump(logic [COUNT_W-1:0] count);
    return (count == '1) ? count : count + 1'b1;
  endfunction

  // Decode the slot states
  logic [AVG_SLOTS-1:0] free_mask;
  logic [AVG_SLOTS-1:0] live_mask;
  logic [AVG_SLOTS-1:0] drain_mask;
  logic [AVG_SLOTS-1:0] wait_mask;
  logic [AVG_SLOTS-1:0] claimed_mask;
  /* verilator lint_off UNUSEDSIGNAL */  // read by the bound checker
  logic [AVG_SLOTS-1:0] closing_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  always_comb begin
    for (int i = 0; i < AVG_SLOTS; i++) begin
      free_mask[i] = (slot_q[i].state == SLOT_FREE);
      live_mask[i] = (slot_q[i].state == SLOT_OPENED) || (slot_q[i].state == SLOT_LIVE);
      drain_mask[i] = (slot_q[i].state == SLOT_DRAIN);
      wait_mask[i] = (slot_q[i].state == SLOT_WAIT) || (slot_q[i].state == SLOT_WAIT_ABORTED);
      claimed_mask[i] = (slot_q[i].state == SLOT_CLAIMED);
      closing_mask[i] = (slot_q[i].state == SLOT_CLOSING);
    end
  end

  // Offer the lowest free slot
  always_comb begin
    avg_claim_slot = '0;
    for (int i = AVG_SLOTS - 1; i >= 0; i--) begin
      if (free_mask[i]) begin
        avg_claim_slot = SLOT_IDX_W'(i);
      end
    end
  end

  assign avg_claim_ready = rst_n && (free_mask != '0);

  // Watch burst events between scheduler and matcher
  logic open_burst;
  logic burst_end;
  logic local_outcome;
  logic abort_taken;
  logic finish_returned;
  logic [AVG_SLOTS-1:0] end_hit;
  logic [AVG_SLOTS-1:0] outcome_hit;
  logic [AVG_SLOTS-1:0] abort_hit;

  assign open_burst = xchg.open_valid && xchg.open_role == ROLE_INITIATOR && !xchg.open_retry;
  assign burst_end = xchg.out_valid && xchg.out_ready && xchg.out_kind == OUT_BURST_END;
  assign local_outcome = xchg.out_valid && xchg.out_ready && xchg.out_kind == OUT_NEXT;
  assign abort_taken = xchg.abort_valid && xchg.abort_ready;
  assign finish_returned = xchg.credit_valid && xchg.credit_count == 2'd2;

  always_comb begin
    for (int i = 0; i < AVG_SLOTS; i++) begin
      end_hit[i] = burst_end && live_mask[i] && slot_q[i].session == xchg.out_session &&
          slot_q[i].gen == xchg.out_gen;
      outcome_hit[i] = local_outcome && live_mask[i] && slot_q[i].session == xchg.out_session &&
          slot_q[i].gen == xchg.out_gen;
      abort_hit[i] = abort_taken && live_mask[i] && slot_q[i].session == xchg.abort_session;
    end
  end

  // Take exchanges from the matcher
  avg_xchg_t incoming;
  logic calc_ready;
  logic take;
  logic known;
  logic compute;
  logic [SLOT_IDX_W-1:0] calc_slot;

  logic calc_live;

  assign incoming = xchg_in.data;

  // The matcher sends bit 3 of the causes as 0, because this unit sets it
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_cause;
  /* verilator lint_on UNUSEDSIGNAL */
  assign unused_cause = incoming.integrity.rtt_floor;

  assign xchg_in.ready = calc_ready;
  assign take = xchg_in.valid && xchg_in.ready;
  assign known = (live_mask[incoming.avg_slot] || drain_mask[incoming.avg_slot]) &&
      slot_q[incoming.avg_slot].session == incoming.session;
  assign compute = take && known && incoming.stamps_valid;

  // A draining burst gets its RTT for the floor answer, but never stores it
  always_ff @(posedge clk) begin
    if (compute) begin
      calc_slot <= incoming.avg_slot;
      calc_live <= live_mask[incoming.avg_slot];
    end
  end

  // Share the multiplier. The owner of an answer alone may ask in the answer's cycle, so the
  // RTT engine chains its second product and the close engine reads its answer for two cycles.
  swr_arith_if #(
      .AW(MULT_AW),
      .BW(MULT_BW),
      .RW(MULT_AW)
  ) calc_mult (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(MULT_AW),
      .BW(MULT_BW),
      .RW(MULT_AW)
  ) close_mult (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic mult_owner_calc;
  logic pick_calc;
  logic pick_close;

  assign pick_calc = calc_mult.req_valid && !(mult.rsp_valid && !mult_owner_calc);
  assign pick_close = close_mult.req_valid && !pick_calc && !(mult.rsp_valid && mult_owner_calc);

  assign mult.req_valid = pick_calc || pick_close;
  assign mult.req_signed = pick_calc ? calc_mult.req_signed : close_mult.req_signed;
  assign mult.a = pick_calc ? calc_mult.a : close_mult.a;
  assign mult.b = pick_calc ? calc_mult.b : close_mult.b;

  assign calc_mult.req_ready = pick_calc && mult.req_ready;
  assign calc_mult.rsp_valid = mult.rsp_valid && mult_owner_calc;
  assign calc_mult.r0 = mult.r0;
  assign calc_mult.r1 = mult.r1;
  assign calc_mult.rsp_err = mult.rsp_err;
  assign close_mult.req_ready = pick_close && mult.req_ready;
  assign close_mult.rsp_valid = mult.rsp_valid && !mult_owner_calc;
  assign close_mult.r0 = mult.r0;
  assign close_mult.r1 = mult.r1;
  assign close_mult.rsp_err = mult.rsp_err;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mult_owner_calc <= 1'b0;
    end else if (mult.req_valid && mult.req_ready) begin
      mult_owner_calc <= pick_calc;
    end
  end

  // Compute each RTT
  logic calc_busy;
  logic calc_done;
  logic calc_accept;
  logic signed [RTT_W-1:0] calc_rtt;
  logic calc_in_range;
  logic calc_answer;
  logic calc_below;

  swr_rtt_calc #(
      .MULT_AW(MULT_AW),
      .MULT_BW(MULT_BW),
      .RTT_W  (RTT_W)
  ) u_calc (
      .clk        (clk),
      .rst_n      (rst_n),
      .offer_valid(xchg_in.valid),
      .t1         (incoming.t1),
      .t2         (incoming.t2),
      .t3         (incoming.t3),
      .t4         (incoming.t4),
      .cfo_hz     (incoming.cfo_hz),
      .recip      (cfg.carrier_recip),
      .ready      (calc_ready),
      .start      (compute),
      .floor_en   (cfg.rtt_floor_en),
      .floor_ps   (cfg.rtt_floor),
      .answer     (calc_answer),
      .below      (calc_below),
      .busy       (calc_busy),
      .done       (calc_done),
      .accept     (calc_accept),
      .rtt        (calc_rtt),
      .in_range   (calc_in_range),
      .mult       (calc_mult)
  );

  // Store the RTT, or count it as dropped
  logic store;
  logic insert_busy;
  logic [SLOT_IDX_W-1:0] insert_slot;

  assign store = calc_done && calc_live && !calc_below && calc_in_range &&
      slot_q[calc_slot].stored != COUNT_W'(AVG_DEPTH);
  assign calc_accept = calc_done && !(store && insert_busy);

  // Insert the value into the slot's sorted entries
  logic insert_start;
  logic insert_ram_en;
  logic insert_ram_we;
  logic [INDEX_W-1:0] insert_index;
  logic signed [RTT_W-1:0] insert_wdata;
  logic signed [RTT_W-1:0] ram_rdata;

  assign insert_start = store && calc_accept;

  // Answer the floor check once the RTT is known, or in the cycle after a transfer that has no RTT
  logic answer_blank;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      answer_blank <= 1'b0;
    end else begin
      answer_blank <= take && !compute;
    end
  end

  assign floor_valid = calc_answer || answer_blank;
  assign floor_flag  = calc_answer && calc_below;

  // Drop at the transfer or when the RTT is ready, never both in one cycle
  logic drop;
  logic [SLOT_IDX_W-1:0] drop_slot;

  assign drop = (take && known && !compute) || (calc_accept && !store);
  assign drop_slot = calc_accept ? calc_slot : incoming.avg_slot;

  swr_rtt_insert #(
      .RTT_W(RTT_W)
  ) u_insert (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (insert_start),
      .start_slot (calc_slot),
      .start_count(slot_q[calc_slot].stored[INDEX_W-1:0]),
      .start_value(calc_rtt),
      .busy       (insert_busy),
      .slot       (insert_slot),
      .ram_en     (insert_ram_en),
      .ram_we     (insert_ram_we),
      .ram_index  (insert_index),
      .ram_wdata  (insert_wdata),
      .ram_rdata  (ram_rdata)
  );

  // Close bursts once neither engine holds one of their values
  logic close_start;
  logic close_busy;
  logic close_done;
  logic [SLOT_IDX_W-1:0] close_slot;
  logic [SLOT_IDX_W-1:0] close_pick;
  logic close_pick_aborted;
  logic [AVG_SLOTS-1:0] close_ready_mask;
  logic close_rd_req;
  logic [INDEX_W-1:0] close_rd_index;
  logic close_rd_grant;

  always_comb begin
    close_ready_mask = wait_mask;
    if (calc_busy) begin
      close_ready_mask[calc_slot] = 1'b0;
    end
    if (insert_busy) begin
      close_ready_mask[insert_slot] = 1'b0;
    end
  end

  // Pick round robin from the slot after the last one closed
  logic [SLOT_IDX_W-1:0] candidate;

  always_comb begin
    candidate  = close_next;
    close_pick = close_next;
    for (int offset = AVG_SLOTS - 1; offset >= 0; offset--) begin
      candidate = close_next + SLOT_IDX_W'(offset);
      if (close_ready_mask[candidate]) begin
        close_pick = candidate;
      end
    end
  end

  assign close_start = !close_busy && (close_ready_mask != '0);
  assign close_pick_aborted = (slot_q[close_pick].state == SLOT_WAIT_ABORTED);

  swr_rtt_close #(
      .MULT_AW(MULT_AW),
      .MULT_BW(MULT_BW),
      .DIV_AW (DIV_AW),
      .DIV_BW (DIV_BW),
      .RTT_W  (RTT_W)
  ) u_close (
      .clk          (clk),
      .rst_n        (rst_n),
      .trim_frac    (cfg.trim_frac),
      .start        (close_start),
      .start_slot   (close_pick),
      .start_aborted(close_pick_aborted),
      .busy         (close_busy),
      .slot         (close_slot),
      .done         (close_done),
      .session      (slot_q[close_slot].session),
      .burst_seq    (slot_q[close_slot].burst_seq),
      .stored       (slot_q[close_slot].stored),
      .dropped      (slot_q[close_slot].dropped),
      .flagged      (slot_q[close_slot].flagged),
      .causes       (slot_q[close_slot].causes),
      .rd_req       (close_rd_req),
      .rd_index     (close_rd_index),
      .rd_grant     (close_rd_grant),
      .rd_data      (ram_rdata),
      .mult         (close_mult),
      .div          (div),
      .summary      (summary)
  );

  // Keep the values in one RAM, the insertion ahead of the close read
  logic ram_en;
  logic ram_we;
  logic [SLOT_IDX_W+INDEX_W-1:0] ram_addr;
  logic [RAM_W-1:0] ram_wdata;
  /* verilator lint_off UNUSEDSIGNAL */  // values fill the low bits of the macro word
  logic [RAM_W-1:0] ram_rdata_raw;
  /* verilator lint_on UNUSEDSIGNAL */

  assign close_rd_grant = close_rd_req && !insert_busy;
  assign ram_en = insert_ram_en || close_rd_grant;
  assign ram_we = insert_busy && insert_ram_we;
  assign ram_addr = insert_busy ? {insert_slot, insert_index} : {close_slot, close_rd_index};
  assign ram_wdata = RAM_W'(insert_wdata);
  assign ram_rdata = ram_rdata_raw[RTT_W-1:0];

  swr_ram_sp #(
      .DEPTH(AVG_SLOTS * AVG_DEPTH),
      .WIDTH(RAM_W)
  ) u_values (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata_raw)
  );

  // Update the slot table
  always_comb begin
    for (int i = 0; i < AVG_SLOTS; i++) begin
      slot_d[i] = slot_q[i];
    end

    if (avg_claim_valid && avg_claim_ready) begin
      slot_d[avg_claim_slot].state = SLOT_CLAIMED;
    end
    if (avg_free_valid && claimed_mask[avg_free_slot]) begin
      slot_d[avg_free_slot].state = SLOT_FREE;
    end

    if (open_burst) begin
      slot_d[xchg.open_avg_slot] = '0;
      slot_d[xchg.open_avg_slot].state = SLOT_OPENED;
      slot_d[xchg.open_avg_slot].session = xchg.open_session;
      slot_d[xchg.open_avg_slot].gen = xchg.open_gen;
      slot_d[xchg.open_avg_slot].burst_seq = xchg.open_burst_seq;
    end

    for (int i = 0; i < AVG_SLOTS; i++) begin
      if (outcome_hit[i]) begin
        slot_d[i].state = SLOT_LIVE;
      end

      // A burst that ends before any exchange gave an outcome had its request fail
      if (end_hit[i]) begin
        slot_d[i].state = (slot_q[i].state == SLOT_LIVE) ? SLOT_WAIT : SLOT_FREE;
      end
      if (abort_hit[i]) begin
        slot_d[i].state = SLOT_DRAIN;
      end
      if (drain_mask[i] && finish_pending == '0) begin
        slot_d[i].state = SLOT_WAIT_ABORTED;
      end

      // Gather the causes of every exchange of the burst
      if (take && known && incoming.avg_slot == SLOT_IDX_W'(i)) begin
        slot_d[i].causes = slot_q[i].causes | incoming.integrity[2:0];
      end
    end

    // Count stored values, and exchanges that leave no value
    if (calc_accept && calc_below) begin
      slot_d[calc_slot].flagged = bump(slot_q[calc_slot].flagged);
    end
    if (store && calc_accept) begin
      slot_d[calc_slot].stored = slot_q[calc_slot].stored + 1'b1;
    end
    if (drop) begin
      slot_d[drop_slot].dropped = bump(slot_q[drop_slot].dropped);
    end

    if (close_start) begin
      slot_d[close_pick].state = SLOT_CLOSING;
    end
    if (close_done) begin
      slot_d[close_slot].state = SLOT_FREE;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i < AVG_SLOTS; i++) begin
        slot_q[i] <= '0;
      end
      finish_pending <= '0;
      close_next <= '0;
      cnt_event <= '0;
    end else begin
      for (int i = 0; i < AVG_SLOTS; i++) begin
        slot_q[i] <= slot_d[i];
      end

      // Count bursts ended by the matcher whose credits are still out
      if (finish_pending == '0 && finish_returned) begin
        finish_pending <= finish_pending + PENDING_W'(burst_end) + PENDING_W'(abort_hit != '0);
      end else begin
        finish_pending <= finish_pending + PENDING_W'(burst_end) + PENDING_W'(abort_hit != '0) -
            PENDING_W'(finish_returned);
      end

      if (close_start) begin
        close_next <= close_pick + 1'b1;
      end
      // Signal summaries and orphans to the counter file
      cnt_event.bursts  <= close_done;
      cnt_event.orphans <= take && !known;
    end
  end

endmodule
