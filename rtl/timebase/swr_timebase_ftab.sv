// Frame table

module swr_timebase_ftab
  import swr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the phase is already in the time
    input phy_evt_t alloc_evt,
    /* verilator lint_on UNUSEDSIGNAL */
    input ts_t      alloc_time,
    input epoch_t   alloc_epoch,

    input logic     cfo_valid,
    input phy_cfo_t cfo,

    input logic         result_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the position is already in the arrival time
    input meas_result_t result,
    /* verilator lint_on UNUSEDSIGNAL */
    input ts_t          result_toa,

    input  logic        [FTAB_IDX_W-1:0] snap_index,
    output ts_t                          snap_time,
    output logic signed [  COARSE_W-1:0] snap_coarse,
    output bw_e                          snap_bw,

    swr_ftab_meas_if.ftab meas,
    swr_ftab_join_if.ftab matcher,

    output logic [31:0] cnt_meas_done,
    output logic [31:0] cnt_meas_invalid,
    output logic [31:0] cnt_evict,
    output logic [31:0] cnt_claim_lost,
    output logic [31:0] cnt_orphan
);

  localparam int unsigned N = FTAB_ENTRIES;
  localparam int unsigned IW = FTAB_IDX_W;

  // Join operations, as coded in the join interface
  localparam logic [1:0] OP_CLAIM_RX = 2'd0;
  localparam logic [1:0] OP_CLAIM_TX = 2'd1;
  localparam logic [1:0] OP_CANCEL = 2'd2;

  // Control state per entry
  logic [N-1:0] live;
  logic [N-1:0] claimed;
  meas_status_e status[N];

  // Frame data per entry
  tag_t tag[N];
  evt_kind_e kind[N];
  bw_e bw[N];
  logic [MAP_W-1:0] tone_map[N];
  logic [CHAIN_W-1:0] chain_field[N];
  logic signed [COARSE_W-1:0] coarse[N];
  logic signed [TOFF_W-1:0] toff[N];
  ts_t stamp_time[N];
  epoch_t epoch[N];
  logic signed [CFO_W-1:0] cfo_hz[N];
  slot_t slot[N];
  logic [SNR_W-1:0] snr[N];
  logic [LOS_W-1:0] los_ratio[N];
  fp_flags_t flags[N];
  chain_t result_chain[N];

  // Answer and miss registers
  logic rsp_valid;
  join_rsp_t rsp;
  logic miss_valid;
  slot_t miss_slot;
  tag_t miss_tag;

  function automatic logic is_drop(meas_status_e value);
    return value inside {MEAS_DROP_BUSY, MEAS_DROP_NOEVT, MEAS_DROP_MAP, MEAS_DROP_SIZE,
                         MEAS_DROP_OVFL, MEAS_DROP_COUNT, MEAS_DROP_INCMP};
  endfunction

  function automatic logic is_final(meas_status_e value);
    return is_drop(value) || value inside {MEAS_TX, MEAS_DONE, MEAS_INVALID};
  endfunction

  // Answer the admission lookup from the flops
  logic [IW-1:0] lookup_index;
  logic lookup_hit;
  assign lookup_index = meas.lookup_tag[IW-1:0];
  assign lookup_hit = live[lookup_index] && (tag[lookup_index] == meas.lookup_tag) &&
      (kind[lookup_index] == EVT_RX) && (status[lookup_index] == MEAS_NONE);
  assign meas.lookup_hit = lookup_hit;
  assign meas.lookup_bw = lookup_hit ? bw[lookup_index] : BW_20;
  assign meas.lookup_map = lookup_hit ? tone_map[lookup_index] : '0;
  assign meas.lookup_chains_m1 = lookup_hit ? chain_field[lookup_index] : '0;
  assign meas.lookup_toff = lookup_hit ? toff[lookup_index] : '0;

  // Read the entry a result refers to
  assign snap_time = stamp_time[snap_index];
  assign snap_coarse = coarse[snap_index];
  assign snap_bw = bw[snap_index];

  // Decode the join request
  logic [IW-1:0] join_index;
  logic join_match;
  logic join_claim;
  logic claim_hit;
  logic join_fire;
  logic cancel_hit;
  assign join_index = matcher.req_tag[IW-1:0];
  assign join_match = live[join_index] && (tag[join_index] == matcher.req_tag);
  assign join_claim = (matcher.req_op == OP_CLAIM_RX) || (matcher.req_op == OP_CLAIM_TX);
  assign claim_hit = join_claim && join_match && !claimed[join_index] &&
      ((matcher.req_op == OP_CLAIM_TX) == (kind[join_index] == EVT_TX));
  assign cancel_hit = (matcher.req_op == OP_CANCEL) && join_match &&
      claimed[join_index] && (slot[join_index] == matcher.req_slot);
  assign matcher.req_ready = rst_n && !miss_valid;
  assign join_fire = matcher.req_valid && matcher.req_ready;

  // Pick the lowest claimed entry with a final status
  logic [N-1:0] due;
  logic pick_any;
  logic [IW-1:0] pick_index;
  logic rsp_free;
  logic load_miss;
  logic load_pick;

  always_comb begin
    pick_any   = 1'b0;
    pick_index = '0;
    for (int unsigned entry = 0; entry < N; entry++) begin
      due[entry] = live[entry] && claimed[entry] && is_final(status[entry]);
    end
    for (int entry = N - 1; entry >= 0; entry--) begin
      if (due[entry]) begin
        pick_any   = 1'b1;
        pick_index = IW'(entry);
      end
    end
  end

  assign rsp_free  = !rsp_valid || matcher.rsp_ready;
  assign load_miss = rsp_free && miss_valid;
  assign load_pick = rsp_free && !miss_valid && pick_any;

  // Build the answer of the picked entry
  join_rsp_t pick_rsp;
  always_comb begin
    meas_status_e pick_status;
    pick_status        = status[pick_index];
    pick_rsp           = '0;
    pick_rsp.slot      = slot[pick_index];
    pick_rsp.tag       = tag[pick_index];
    pick_rsp.status    = pick_status;
    pick_rsp.stamp     = (pick_status inside {MEAS_TX, MEAS_DONE}) ? stamp_time[pick_index] : '0;
    pick_rsp.epoch     = epoch[pick_index];
    pick_rsp.cfo_hz    = cfo_hz[pick_index];
    pick_rsp.snr       = snr[pick_index];
    pick_rsp.los_ratio = los_ratio[pick_index];
    pick_rsp.flags     = flags[pick_index];
    pick_rsp.chain     = result_chain[pick_index];
  end

  // Hold the answer and the miss answer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_valid  <= 1'b0;
      miss_valid <= 1'b0;
    end else begin
      if (load_miss || load_pick) begin
        rsp_valid <= 1'b1;
      end else if (matcher.rsp_ready) begin
        rsp_valid <= 1'b0;
      end
      if (load_miss) begin
        miss_valid <= 1'b0;
      end else if (join_fire && join_claim && !claim_hit) begin
        miss_valid <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (join_fire && join_claim && !claim_hit) begin
      miss_slot <= matcher.req_slot;
      miss_tag  <= matcher.req_tag;
    end
    if (load_miss) begin
      rsp        <= '0;
      rsp.slot   <= miss_slot;
      rsp.tag    <= miss_tag;
      rsp.status <= MEAS_NONE;
    end else if (load_pick) begin
      rsp <= pick_rsp;
    end
  end

  assign matcher.rsp_valid = rsp_valid;
  assign matcher.rsp = rsp;

  // Qualify the writes against their entries
  logic [IW-1:0] mark_index;
  logic mark_match;
  logic [IW-1:0] cfo_index;
  logic cfo_match;
  logic [IW-1:0] result_index;
  logic result_match;
  logic [IW-1:0] alloc_index;
  logic alloc_over_live;

  assign mark_index = meas.mark_tag[IW-1:0];
  assign mark_match = meas.mark_valid && live[mark_index] &&
      (tag[mark_index] == meas.mark_tag) && (kind[mark_index] == EVT_RX);
  assign cfo_index = cfo.tag[IW-1:0];
  assign cfo_match = cfo_valid && live[cfo_index] && (tag[cfo_index] == cfo.tag) &&
      (kind[cfo_index] == EVT_RX);
  assign result_index = result.tag[IW-1:0];
  assign result_match = result_valid && live[result_index] &&
      (tag[result_index] == result.tag) && (kind[result_index] == EVT_RX) &&
      (status[result_index] == MEAS_PENDING);
  assign alloc_index = alloc_evt.tag[IW-1:0];
  assign alloc_over_live = alloc_valid && live[alloc_index] &&
      !(load_pick && (pick_index == alloc_index));

  // Update the control state, allocation last so that it overrides
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live    <= '0;
      claimed <= '0;
      for (int unsigned entry = 0; entry < N; entry++) begin
        status[entry] <= MEAS_NONE;
      end
    end else begin
      for (int unsigned entry = 0; entry < N; entry++) begin
        if (join_fire && (join_index == IW'(entry)) && claim_hit) begin
          claimed[entry] <= 1'b1;
        end
        if (join_fire && (join_index == IW'(entry)) && cancel_hit) begin
          claimed[entry] <= 1'b0;
        end

        if (mark_match && (mark_index == IW'(entry))) begin
          if (meas.mark_status == MEAS_PENDING && status[entry] == MEAS_NONE) begin
            status[entry] <= MEAS_PENDING;
          end else if (is_drop(
                  meas.mark_status
              ) && (status[entry] inside {MEAS_NONE, MEAS_PENDING})) begin
            status[entry] <= meas.mark_status;
          end
        end

        if (result_match && (result_index == IW'(entry))) begin
          status[entry] <= result.valid ? MEAS_DONE : MEAS_INVALID;
        end

        if (load_pick && (pick_index == IW'(entry))) begin
          live[entry]    <= 1'b0;
          claimed[entry] <= 1'b0;
        end

        if (alloc_valid && (alloc_index == IW'(entry))) begin
          live[entry]    <= 1'b1;
          claimed[entry] <= 1'b0;
          status[entry]  <= (alloc_evt.kind == EVT_TX) ? MEAS_TX : MEAS_NONE;
        end
      end
    end
  end

  // Update the frame data
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (join_fire && (join_index == IW'(entry)) && claim_hit) begin
        slot[entry] <= matcher.req_slot;
      end

      if (cfo_match && (cfo_index == IW'(entry))) begin
        cfo_hz[entry] <= cfo.cfo_hz;
      end

      if (result_match && (result_index == IW'(entry))) begin
        if (result.valid) begin
          stamp_time[entry] <= result_toa;
        end
        snr[entry]          <= result.snr;
        los_ratio[entry]    <= result.los_ratio;
        flags[entry]        <= result.flags;
        result_chain[entry] <= result.chain;
      end

      if (alloc_valid && (alloc_index == IW'(entry))) begin
        tag[entry]          <= alloc_evt.tag;
        kind[entry]         <= alloc_evt.kind;
        bw[entry]           <= alloc_evt.bw;
        tone_map[entry]     <= alloc_evt.tone_map;
        chain_field[entry]  <= alloc_evt.chain_field;
        coarse[entry]       <= alloc_evt.coarse;
        toff[entry]         <= alloc_evt.toff;
        stamp_time[entry]   <= alloc_time;
        epoch[entry]        <= alloc_epoch;
        cfo_hz[entry]       <= '0;
        snr[entry]          <= '0;
        los_ratio[entry]    <= '0;
        flags[entry]        <= '0;
        result_chain[entry] <= (alloc_evt.kind == EVT_TX) ? alloc_evt.chain_field : '0;
      end
    end
  end

  // Count outcomes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_meas_done    <= '0;
      cnt_meas_invalid <= '0;
      cnt_evict        <= '0;
      cnt_claim_lost   <= '0;
      cnt_orphan       <= '0;
    end else begin
      if (result_valid && result.valid) begin
        cnt_meas_done <= cnt_meas_done + 1'b1;
      end
      if (result_valid && !result.valid) begin
        cnt_meas_invalid <= cnt_meas_invalid + 1'b1;
      end
      if (alloc_over_live && !claimed[alloc_index]) begin
        cnt_evict <= cnt_evict + 1'b1;
      end
      if (alloc_over_live && claimed[alloc_index]) begin
        cnt_claim_lost <= cnt_claim_lost + 1'b1;
      end
      cnt_orphan <= cnt_orphan + 32'(cfo_valid && !cfo_match) + 32'(result_valid && !result_match);
    end
  end

endmodule
