// Frame table

module swr_timebase_ftab
  import swr_pkg::*;
  import swr_cfg_pkg::*;
#(
    localparam int unsigned IW = FTAB_IDX_W,
    localparam int unsigned CAL_IDX_W = $clog2(CAL_ENTRIES)
) (
    input logic clk,
    input logic rst_n,

    input logic     alloc_valid,
    /* verilator lint_off UNUSEDSIGNAL */  // the phase and the time fields go to the stamp
    input phy_evt_t alloc_evt,
    /* verilator lint_on UNUSEDSIGNAL */

    input logic                      stamp_valid,
    input logic        [     IW-1:0] stamp_index,
    input epoch_t                    stamp_epoch,
    input bw_e                       stamp_bw,
    input logic        [  MAP_W-1:0] stamp_map,
    input logic        [CHAIN_W-1:0] stamp_chain_field,
    input logic signed [ TOFF_W-1:0] stamp_toff,

    input logic                       word_valid,
    input logic        [      IW-1:0] word_index,
    input logic signed [COARSE_W-1:0] word_coarse,
    input ts_t                        word_time,

    input logic     cfo_valid,
    input phy_cfo_t cfo,

    input  tag_t result_tag,
    output logic result_match,
    output bw_e  result_bw,

    input  logic                       result_read_req,
    input  logic                       result_read_time,
    input  logic                       result_read_hold,
    output logic                       result_read_grant,
    output ts_t                        read_stamp,
    output logic signed [COARSE_W-1:0] read_coarse,
    output epoch_t                     read_epoch,

    input  logic                  result_write_req,
    input  logic                  result_write_quality,
    output logic                  result_write_grant,
    input  ts_t                   write_toa,
    input  epoch_t                write_epoch,
    input  chain_t                write_chain,
    input  fp_flags_t             write_flags,
    input  logic      [      2:0] write_causes,
    input  logic      [SNR_W-1:0] write_snr,
    input  logic      [LOS_W-1:0] write_los,

    input  logic result_done,
    input  logic result_done_valid,
    input  logic result_written,
    output logic result_read_lost,

    // TX calibration rows, the fourth word of each entry's address
    input  logic                   cal_read_req,
    input  logic [  CAL_IDX_W-1:0] cal_read_index,
    output logic                   cal_read_grant,
    input  logic                   cal_write_req,
    input  logic [  CAL_IDX_W-1:0] cal_write_index,
    input  logic [      CAL_W-1:0] cal_write_data,
    output logic                   cal_write_grant,
    input  logic [CAL_ENTRIES-1:0] cal_written,
    output logic [      CAL_W-1:0] cal_rdata,
    output logic                   tx_cal_use,

    swr_ftab_meas_if.ftab meas,
    swr_ftab_join_if.ftab matcher,

    output tb_cnt_evt_t cnt_event
);

  localparam int unsigned N = FTAB_ENTRIES;
  localparam int unsigned WORDS = 4;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS);
  localparam int unsigned WORD_W = 64;
  localparam int unsigned ADDR_W = IW + WORD_SEL_W;
  localparam int unsigned TAG_HIGH_W = TAG_W - IW;

  // Join operations, as coded in the join interface
  localparam logic [1:0] OP_CLAIM_RX = 2'd0;
  localparam logic [1:0] OP_CLAIM_TX = 2'd1;
  localparam logic [1:0] OP_CANCEL = 2'd2;

  // Register file words of an entry
  localparam logic [WORD_SEL_W-1:0] WORD_TIME = 2'd0;
  localparam logic [WORD_SEL_W-1:0] WORD_INFO = 2'd1;
  localparam logic [WORD_SEL_W-1:0] WORD_TOA = 2'd2;
  localparam logic [WORD_SEL_W-1:0] WORD_CAL = 2'd3;

  typedef struct packed {
    logic signed [COARSE_W-1:0] coarse;
    ts_t stamp;
  } time_word_t;

  localparam int unsigned CAUSE_W = 3;
  localparam int unsigned INFO_USED_W = EPOCH_W + CHAIN_W + $bits(
      fp_flags_t
  ) + BW_W + MAP_W + CHAIN_W + TOFF_W + CAUSE_W;

  // The event's RX parameters share the info word with the epoch, and the result's write
  // clears them, because nothing reads them after the arrival time has taken the bandwidth
  typedef struct packed {
    logic [WORD_W-INFO_USED_W-1:0] spare;
    logic [CAUSE_W-1:0] causes;
    logic signed [TOFF_W-1:0] toff;
    logic [CHAIN_W-1:0] chain_field;
    logic [MAP_W-1:0] tone_map;
    bw_e bw;
    fp_flags_t flags;
    chain_t chain;
    epoch_t epoch;
  } info_word_t;

  typedef struct packed {
    logic [LOS_W-1:0] los_ratio;
    logic [SNR_W-1:0] snr;
    ts_t toa;
  } toa_word_t;

  typedef enum logic [1:0] {
    F_IDLE,
    F_INFO,
    F_STAMP,
    F_LOAD
  } fetch_e;

  // Control state per entry
  logic [N-1:0] live;
  logic [N-1:0] claimed;
  logic [N-1:0] due;
  meas_status_e status[N];

  // Fields kept in flops: the lookup answers from them in the cycle it is asked.
  // An entry's index is the low part of its tag, so only the high part is kept.
  logic [TAG_HIGH_W-1:0] tag_high[N];
  evt_kind_e kind[N];
  slot_t slot_n[N];

  // The CFO values sit in a register file of their own, and a flag per entry tells whether
  // the entry's value was written since its allocation, so that the allocation writes no zero
  logic [N-1:0] cfo_set;

  // Answer, miss and fetch registers. The answer and the slots are stored inverted, because
  // the library's flop has only an inverted output and the answer leaves the unit as it is.
  logic rsp_valid;
  join_rsp_t rsp_n;
  logic miss_valid;
  slot_t miss_slot;
  tag_t miss_tag;
  fetch_e fetch_state;
  logic [IW-1:0] fetch_index;


  function automatic logic is_drop(meas_status_e value);
    return value inside {MEAS_DROP_BUSY, MEAS_DROP_NOEVT, MEAS_DROP_MAP, MEAS_DROP_SIZE,
                         MEAS_DROP_OVFL, MEAS_DROP_COUNT, MEAS_DROP_INCMP};
  endfunction

  // Every status that an entry can hold is final but for these two
  function automatic logic is_final(meas_status_e value);
    return !(value inside {MEAS_NONE, MEAS_PENDING});
  endfunction

  function automatic logic has_result(meas_status_e value);
    return value inside {MEAS_DONE, MEAS_INVALID};
  endfunction

  // Answer the admission lookup from the flops
  logic [IW-1:0] lookup_index;
  logic lookup_hit;
  assign lookup_index = meas.lookup_tag[IW-1:0];
  assign lookup_hit = live[lookup_index] && (tag_high[lookup_index] == meas.lookup_tag[TAG_W-1:IW]) &&
      (kind[lookup_index] == EVT_RX) && (status[lookup_index] == MEAS_NONE);
  assign meas.lookup_hit = lookup_hit;

  // Qualify the result against its entry
  logic [IW-1:0] result_index;
  assign result_index = result_tag[IW-1:0];
  assign result_match = live[result_index] && (tag_high[result_index] == result_tag[TAG_W-1:IW]) &&
      (kind[result_index] == EVT_RX) && (status[result_index] == MEAS_PENDING);

  // Decode the join request
  logic [IW-1:0] join_index;
  logic join_match;
  logic join_claim;
  logic claim_hit;
  logic join_fire;
  logic cancel_hit;
  logic fetch_busy;
  assign fetch_busy = (fetch_state != F_IDLE);
  assign join_index = matcher.req_tag[IW-1:0];
  assign join_match = live[join_index] && (tag_high[join_index] == matcher.req_tag[TAG_W-1:IW]);
  assign join_claim = (matcher.req_op == OP_CLAIM_RX) || (matcher.req_op == OP_CLAIM_TX);
  assign claim_hit = join_claim && join_match && !claimed[join_index] &&
      ((matcher.req_op == OP_CLAIM_TX) == (kind[join_index] == EVT_TX));
  assign cancel_hit = (matcher.req_op == OP_CANCEL) && join_match &&
      claimed[join_index] && (slot_n[join_index] == ~matcher.req_slot) &&
      !(fetch_busy && (fetch_index == join_index));
  assign matcher.req_ready = rst_n && !miss_valid;
  assign join_fire = matcher.req_valid && matcher.req_ready;

  // Pick the lowest entry whose answer is due
  logic pick_any;
  logic [IW-1:0] pick_index;

  always_comb begin
    pick_any   = 1'b0;
    pick_index = '0;
    for (int entry = N - 1; entry >= 0; entry--) begin
      if (due[entry]) begin
        pick_any   = 1'b1;
        pick_index = IW'(entry);
      end
    end
  end

  // Place the writes of the last timing event ahead of the result's writes
  logic [IW-1:0] alloc_index;
  logic time_write;
  logic info_write;
  assign alloc_index = alloc_evt.tag[IW-1:0];
  assign time_write = word_valid;
  assign info_write = stamp_valid && !time_write;
  assign result_write_grant = result_write_req && !time_write && !info_write;

  // A TX event reads its calibration row in its own cycle, ahead of every other read, and no
  // calibration row is written in that cycle
  logic phy_cal_read;
  logic [CAL_IDX_W-1:0] phy_cal_index;
  assign phy_cal_read = alloc_valid && (alloc_evt.kind == EVT_TX);
  assign phy_cal_index = {alloc_evt.chain_field, alloc_evt.bw};
  assign cal_write_grant = cal_write_req && !time_write && !info_write && !result_write_req &&
      !phy_cal_read;

  logic ram_we;
  logic [ADDR_W-1:0] ram_waddr;
  logic [WORD_W-1:0] ram_wdata;
  info_word_t event_info;
  info_word_t result_info;
  toa_word_t result_toa;

  assign event_info = '{
          spare: '0,
          causes: '0,
          toff: stamp_toff,
          chain_field: stamp_chain_field,
          tone_map: stamp_map,
          bw: stamp_bw,
          flags: '0,
          chain: '0,
          epoch: stamp_epoch
      };
  assign result_info = '{
          spare: '0,
          causes: write_causes,
          toff: '0,
          chain_field: '0,
          tone_map: '0,
          bw: BW_20,
          flags: write_flags,
          chain: write_chain,
          epoch: write_epoch
      };
  assign result_toa = '{los_ratio: write_los, snr: write_snr, toa: write_toa};

  always_comb begin
    ram_we = time_write || info_write || result_write_grant || cal_write_grant;
    if (time_write) begin
      ram_waddr = {word_index, WORD_TIME};
      ram_wdata = {word_coarse, word_time};
    end else if (info_write) begin
      ram_waddr = {stamp_index, WORD_INFO};
      ram_wdata = event_info;
    end else if (result_write_req) begin
      ram_waddr = {result_index, result_write_quality ? WORD_INFO : WORD_TOA};
      ram_wdata = result_write_quality ? WORD_W'(result_info) : WORD_W'(result_toa);
    end else begin
      ram_waddr = {cal_write_index, WORD_CAL};
      ram_wdata = WORD_W'(cal_write_data);
    end
  end

  // Hold a read back while its entry is allocated or one of its words is not written yet
  function automatic logic read_blocked(
      logic [IW-1:0] index, logic alloc_now, logic [IW-1:0] alloc_at, logic stamp_now,
      logic [IW-1:0] stamp_at, logic word_now, logic [IW-1:0] word_at);
    return (alloc_now && (alloc_at == index)) || (stamp_now && (stamp_at == index)) ||
        (word_now && (word_at == index));
  endfunction

  // Read the admission's parameters ahead of the answer and the result, but never an info
  // word that is written in the same cycle, because the macro gives no data for it
  logic [IW-1:0] param_index;
  logic param_grant;
  logic info_written_now;
  assign param_index = meas.param_tag[IW-1:0];
  assign info_written_now = (info_write && (stamp_index == param_index)) ||
      (result_write_grant && result_write_quality && (result_index == param_index));
  assign param_grant = meas.param_req && !phy_cal_read && !info_written_now;
  assign meas.param_gnt = param_grant;

  // Read for the answer first, then for the result, and leave the read data
  // alone while the result adds it in two halves
  logic fetch_read_req;
  logic [IW-1:0] fetch_read_index;
  logic [WORD_SEL_W-1:0] fetch_read_word;
  logic fetch_read_grant;
  logic [WORD_SEL_W-1:0] result_read_word;
  logic ram_re;
  logic [ADDR_W-1:0] ram_raddr;
  logic [WORD_W-1:0] ram_rdata;

  assign result_read_word = result_read_time ? WORD_TIME : WORD_INFO;
  assign fetch_read_grant = fetch_read_req && !phy_cal_read && !param_grant && !result_read_hold &&
      !read_blocked(
      fetch_read_index, alloc_valid, alloc_index, stamp_valid, stamp_index, word_valid, word_index
  );
  assign result_read_grant = result_read_req && !phy_cal_read && !param_grant && !fetch_read_grant &&
      !read_blocked(
      result_index, alloc_valid, alloc_index, stamp_valid, stamp_index, word_valid, word_index
  );
  assign cal_read_grant = cal_read_req && !phy_cal_read && !param_grant && !fetch_read_grant &&
      !result_read_grant && !result_read_hold;
  assign result_read_lost = result_read_hold && (phy_cal_read || param_grant);
  assign ram_re = phy_cal_read || param_grant || fetch_read_grant || result_read_grant ||
      cal_read_grant;

  always_comb begin
    if (phy_cal_read) begin
      ram_raddr = {phy_cal_index, WORD_CAL};
    end else if (param_grant) begin
      ram_raddr = {param_index, WORD_INFO};
    end else if (fetch_read_grant) begin
      ram_raddr = {fetch_read_index, fetch_read_word};
    end else if (result_read_grant) begin
      ram_raddr = {result_index, result_read_word};
    end else begin
      ram_raddr = {cal_read_index, WORD_CAL};
    end
  end

  // Tell the stamp whether the row on the read port is a written calibration entry, and the
  // admission whether its entry was a live RX entry of its tag when read
  logic param_live;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_cal_use <= 1'b0;
      param_live <= 1'b0;
    end else begin
      tx_cal_use <= phy_cal_read && cal_written[phy_cal_index];
      param_live <= param_grant && live[param_index] && (kind[param_index] == EVT_RX) &&
          (tag_high[param_index] == meas.param_tag[TAG_W-1:IW]);
    end
  end

  assign cal_rdata = ram_rdata[CAL_W-1:0];

  swr_ram_1r1w #(
      .DEPTH(N * WORDS),
      .WIDTH(WORD_W),
      .MACRO(1'b1)
  ) u_words (
      .clk  (clk),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  time_word_t read_time_word;
  /* verilator lint_off UNUSEDSIGNAL */  // the spare bits are never read
  info_word_t read_info_word;
  /* verilator lint_on UNUSEDSIGNAL */
  toa_word_t  read_toa_word;
  assign read_time_word = ram_rdata;
  assign read_info_word = ram_rdata;
  assign read_toa_word = ram_rdata;
  assign read_stamp = read_time_word.stamp;
  assign read_coarse = read_time_word.coarse;
  assign read_epoch = read_info_word.epoch;
  assign result_bw = read_info_word.bw;

  assign meas.param_live = param_live;
  assign meas.param_bw = read_info_word.bw;
  assign meas.param_map = read_info_word.tone_map;
  assign meas.param_chains_m1 = read_info_word.chain_field;
  assign meas.param_toff = read_info_word.toff;

  // Read the picked entry's CFO as its fetch starts, and take a CFO value written into the
  // fetched entry while the fetch runs straight from the input, because the register file
  // gives no data for a word written in the cycle it is read
  logic cfo_write;
  logic [IW-1:0] cfo_index;
  logic cfo_pick_hit;
  logic cfo_fetch_hit;
  logic cfo_taken;
  logic signed [CFO_W-1:0] cfo_rdata;
  logic signed [CFO_W-1:0] cfo_entry;
  assign cfo_index = cfo.tag[IW-1:0];
  assign cfo_pick_hit = cfo_write && (cfo_index == pick_index);
  assign cfo_fetch_hit = cfo_write && (cfo_index == fetch_index);
  assign cfo_entry = cfo_set[fetch_index] ? cfo_rdata : '0;

  // Fetch the words of the picked entry, then load the answer
  logic rsp_free;
  logic load_miss;
  logic fetch_start;
  logic load_pick;
  logic fetch_abort;
  meas_status_e fetch_status;
  logic fetch_stamp;

  assign rsp_free = !rsp_valid || matcher.rsp_ready;
  assign load_miss = rsp_free && miss_valid && !fetch_busy;
  assign fetch_start = (fetch_state == F_IDLE) && rsp_free && !miss_valid && pick_any &&
      !(alloc_valid && (alloc_index == pick_index));
  assign load_pick = (fetch_state == F_LOAD);
  assign fetch_abort = alloc_valid && (alloc_index == fetch_index) &&
      ((fetch_state == F_INFO) || (fetch_state == F_STAMP));
  assign fetch_status = status[fetch_index];
  assign fetch_stamp = (fetch_status == MEAS_TX) || has_result(fetch_status);

  always_comb begin
    fetch_read_req   = 1'b0;
    fetch_read_index = fetch_index;
    fetch_read_word  = (fetch_status == MEAS_TX) ? WORD_TIME : WORD_TOA;
    unique case (fetch_state)
      F_IDLE: begin
        fetch_read_req   = fetch_start;
        fetch_read_index = pick_index;
        fetch_read_word  = WORD_INFO;
      end
      F_INFO:  fetch_read_req = fetch_stamp && !fetch_abort;
      F_STAMP: fetch_read_req = !fetch_abort;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fetch_state <= F_IDLE;
      rsp_valid   <= 1'b0;
      miss_valid  <= 1'b0;
    end else begin
      unique case (fetch_state)
        F_IDLE: begin
          if (fetch_read_grant) begin
            fetch_state <= F_INFO;
          end
        end
        F_INFO: begin
          if (fetch_abort) begin
            fetch_state <= F_IDLE;
          end else if (!fetch_stamp || fetch_read_grant) begin
            fetch_state <= F_LOAD;
          end else begin
            fetch_state <= F_STAMP;
          end
        end
        F_STAMP: begin
          if (fetch_abort) begin
            fetch_state <= F_IDLE;
          end else if (fetch_read_grant) begin
            fetch_state <= F_LOAD;
          end
        end
        F_LOAD:  fetch_state <= F_IDLE;
        default: fetch_state <= F_IDLE;
      endcase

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
    if (fetch_state == F_IDLE) begin
      fetch_index <= pick_index;
    end
    if (join_fire && join_claim && !claim_hit) begin
      miss_slot <= matcher.req_slot;
      miss_tag  <= matcher.req_tag;
    end

    // Fill the answer while it is not shown, then complete it
    if (load_miss) begin
      rsp_n        <= '1;
      rsp_n.slot   <= ~miss_slot;
      rsp_n.tag    <= ~miss_tag;
      rsp_n.status <= meas_status_e'(~MEAS_NONE);
    end else if (fetch_state == F_INFO) begin
      rsp_n.epoch <= ~read_info_word.epoch;
      if (has_result(fetch_status)) begin
        rsp_n.chain <= ~read_info_word.chain;
        rsp_n.flags <= ~read_info_word.flags;
      end else begin
        rsp_n.chain <= (fetch_status == MEAS_TX) ? ~read_info_word.chain_field : '1;
        rsp_n.flags <= '1;
      end
      rsp_n.integrity <= (fetch_status == MEAS_DONE) ? ~{1'b0, read_info_word.causes} : '1;
    end else if (load_pick) begin
      rsp_n.slot   <= slot_n[fetch_index];
      rsp_n.tag    <= ~{tag_high[fetch_index], fetch_index};
      rsp_n.status <= meas_status_e'(~fetch_status);
      if (fetch_status == MEAS_TX) begin
        rsp_n.stamp <= ~read_time_word.stamp;
      end else if (fetch_status == MEAS_DONE) begin
        rsp_n.stamp <= ~read_toa_word.toa;
      end else begin
        rsp_n.stamp <= '1;
      end
      rsp_n.snr       <= has_result(fetch_status) ? ~read_toa_word.snr : '1;
      rsp_n.los_ratio <= has_result(fetch_status) ? ~read_toa_word.los_ratio : '1;
    end

    // Keep the fetched entry's CFO in the answer
    if (fetch_state == F_IDLE) begin
      cfo_taken <= cfo_pick_hit;
    end
    unique case (fetch_state)
      F_IDLE: begin
        if (fetch_read_grant && cfo_pick_hit) begin
          rsp_n.cfo_hz <= ~cfo.cfo_hz;
        end
      end
      F_INFO: begin
        if (cfo_fetch_hit) begin
          rsp_n.cfo_hz <= ~cfo.cfo_hz;
        end else if (!cfo_taken) begin
          rsp_n.cfo_hz <= ~cfo_entry;
        end
      end
      F_STAMP: begin
        if (cfo_fetch_hit) begin
          rsp_n.cfo_hz <= ~cfo.cfo_hz;
        end
      end
      default: ;
    endcase
  end

  assign matcher.rsp_valid = rsp_valid;
  assign matcher.rsp = ~rsp_n;

  // Qualify the marks and CFO values against their entries
  logic [IW-1:0] mark_index;
  logic mark_match;
  logic cfo_match;
  logic cfo_merge;
  logic alloc_over_live;

  assign mark_index = meas.mark_tag[IW-1:0];
  assign mark_match = meas.mark_valid && live[mark_index] &&
      (tag_high[mark_index] == meas.mark_tag[TAG_W-1:IW]) && (kind[mark_index] == EVT_RX);
  assign cfo_match = cfo_valid && live[cfo_index] && (tag_high[cfo_index] == cfo.tag[TAG_W-1:IW]) &&
      (kind[cfo_index] == EVT_RX);
  assign cfo_merge = cfo_valid && alloc_valid && (alloc_evt.tag == cfo.tag) &&
      (alloc_evt.kind == EVT_RX);
  assign alloc_over_live = alloc_valid && live[alloc_index] &&
      !(load_pick && (fetch_index == alloc_index));

  // Form each entry's next state, allocation last so that it overrides
  logic [N-1:0] live_next;
  logic [N-1:0] claimed_next;
  logic [N-1:0] due_next;
  meas_status_e status_next[N];

  always_comb begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      live_next[entry] = live[entry];
      claimed_next[entry] = claimed[entry];
      status_next[entry] = status[entry];

      if (join_fire && (join_index == IW'(entry)) && claim_hit) begin
        claimed_next[entry] = 1'b1;
      end
      if (join_fire && (join_index == IW'(entry)) && cancel_hit) begin
        claimed_next[entry] = 1'b0;
      end

      if (mark_match && (mark_index == IW'(entry))) begin
        if (meas.mark_status == MEAS_PENDING && status[entry] == MEAS_NONE) begin
          status_next[entry] = MEAS_PENDING;
        end else if (is_drop(
                meas.mark_status
            ) && (status[entry] inside {MEAS_NONE, MEAS_PENDING})) begin
          status_next[entry] = meas.mark_status;
        end
      end

      if (result_written && (result_index == IW'(entry))) begin
        status_next[entry] = result_done_valid ? MEAS_DONE : MEAS_INVALID;
      end

      // Release the entry as its answer is loaded, which marks it answered
      if (load_pick && (fetch_index == IW'(entry))) begin
        live_next[entry]    = 1'b0;
        claimed_next[entry] = 1'b0;
      end

      if (alloc_valid && (alloc_index == IW'(entry))) begin
        live_next[entry]    = 1'b1;
        claimed_next[entry] = 1'b0;
        status_next[entry]  = (alloc_evt.kind == EVT_TX) ? MEAS_TX : MEAS_NONE;
      end

      // Decide the answer from the next state, so a claim and a result at one edge make it
      // due at that edge, once
      due_next[entry] = live_next[entry] && claimed_next[entry] && is_final(status_next[entry]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live    <= '0;
      claimed <= '0;
      due     <= '0;
      for (int unsigned entry = 0; entry < N; entry++) begin
        status[entry] <= MEAS_NONE;
      end
    end else begin
      live    <= live_next;
      claimed <= claimed_next;
      due     <= due_next;
      for (int unsigned entry = 0; entry < N; entry++) begin
        status[entry] <= status_next[entry];
      end
    end
  end

  // Update the fields kept in flops
  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < N; entry++) begin
      if (join_fire && (join_index == IW'(entry)) && claim_hit) begin
        slot_n[entry] <= ~matcher.req_slot;
      end

      if (cfo_write && (cfo_index == IW'(entry))) begin
        cfo_set[entry] <= 1'b1;
      end

      if (alloc_valid && (alloc_index == IW'(entry))) begin
        tag_high[entry] <= alloc_evt.tag[TAG_W-1:IW];
        kind[entry]     <= alloc_evt.kind;
        cfo_set[entry]  <= cfo_merge;
      end
    end
  end

  // Write every CFO value that finds its entry through the one write port
  assign cfo_write = cfo_match || cfo_merge;

  swr_ram_1r1w #(
      .DEPTH(N),
      .WIDTH(CFO_W),
      .MACRO(1'b1)
  ) u_cfo (
      .clk  (clk),
      .re   (fetch_start),
      .raddr(pick_index),
      .rdata(cfo_rdata),
      .we   (cfo_write),
      .waddr(cfo_index),
      .wdata(cfo.cfo_hz)
  );

  // Signal outcomes to the counter file one cycle after they happen
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_event <= '0;
    end else begin
      cnt_event.meas_done <= result_done && result_done_valid;
      cnt_event.meas_invalid <= result_done && !result_done_valid;
      cnt_event.evict <= alloc_over_live && !claimed[alloc_index];
      cnt_event.claim_lost <= alloc_over_live && claimed[alloc_index];
      cnt_event.orphan_cfo <= cfo_valid && !cfo_match && !cfo_merge;
      cnt_event.orphan_result <= result_done && !result_written;
    end
  end

endmodule
