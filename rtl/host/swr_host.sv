// Host interface

module swr_host
  import swr_pkg::*;
  import swr_cfg_pkg::*;
  import swr_reg_pkg::*;
#(
    parameter int unsigned NUM_CHAINS = 4,
    parameter int unsigned LOG2N_MAX = 11,
    parameter int unsigned NUM_SESSIONS = 256,
    parameter bit HAS_INIT = 1'b1,
    parameter bit HAS_AVG = 1'b1,
    parameter bit HAS_RING = 1'b1,
    parameter int unsigned CREDIT_W = 12,
    parameter int unsigned FIFO_RECORDS = 32,
    parameter int unsigned RING_BURSTS = 4
) (
    input logic clk,
    input logic rst_n,

    // AXI4-Lite slave
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axil_awaddr,   // bits [1:0] are ignored
    input  logic [       2:0] s_axil_awprot,   // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              s_axil_awvalid,
    output logic              s_axil_awready,
    input  logic [DATA_W-1:0] s_axil_wdata,
    input  logic [       3:0] s_axil_wstrb,
    input  logic              s_axil_wvalid,
    output logic              s_axil_wready,
    output logic [       1:0] s_axil_bresp,
    output logic              s_axil_bvalid,
    input  logic              s_axil_bready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [ADDR_W-1:0] s_axil_araddr,   // bits [1:0] are ignored
    input  logic [       2:0] s_axil_arprot,   // every access is allowed
    /* verilator lint_on UNUSEDSIGNAL */
    input  logic              s_axil_arvalid,
    output logic              s_axil_arready,
    output logic [DATA_W-1:0] s_axil_rdata,
    output logic [       1:0] s_axil_rresp,
    output logic              s_axil_rvalid,
    input  logic              s_axil_rready,
    output logic              irq,

    // AXI4 ring master
    output logic [ 63:0] m_axi_awaddr,
    output logic [  7:0] m_axi_awlen,
    output logic [  2:0] m_axi_awsize,
    output logic [  1:0] m_axi_awburst,
    output logic [  3:0] m_axi_awcache,
    output logic [  2:0] m_axi_awprot,
    output logic         m_axi_awvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         m_axi_awready,  // unused in AP-lite
    /* verilator lint_on UNUSEDSIGNAL */
    output logic [127:0] m_axi_wdata,
    output logic [ 15:0] m_axi_wstrb,
    output logic         m_axi_wlast,
    output logic         m_axi_wvalid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic         m_axi_wready,   // unused in AP-lite
    input  logic [  1:0] m_axi_bresp,    // unused in AP-lite
    input  logic         m_axi_bvalid,   // unused in AP-lite
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         m_axi_bready,

    // Block configuration and status
    output core_cfg_t cfg,
    input  ts_t       time_now,
    input  epoch_t    time_epoch,
    input  logic      sweep_busy,

    // Counter events
    input tb_cnt_evt_t     tb_cnt_event,
    input ingest_cnt_evt_t ingest_cnt_event,
    input mtch_cnt_evt_t   match_cnt_event,
    input avg_cnt_evt_t    avg_cnt_event,

    // Table windows
    swr_win_if.host sess_win,
    swr_win_if.host tone_win,
    swr_win_if.host pulse_win,
    swr_cal_if.host cal_win,

    // Calibration and tone-map table read ports, highest priority first
    swr_tbl_rd_if.store tbl_admit,
    swr_tbl_rd_if.store tbl_toa,
    swr_tbl_rd_if.store tbl_detect,
    swr_tbl_rd_if.store tbl_refine,

    // Records and result space
    swr_vr_if.dst xrec,
    swr_vr_if.dst srec,
    output logic xrec_done_valid,
    output session_t xrec_done_session,
    output token_t xrec_done_token,
    swr_credit_if.host credit
);

  localparam int unsigned COUNT_W = RING_IDX_W + 1;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned WIN_AW = 16;

  typedef enum logic [2:0] {
    TGT_TONE,
    TGT_PULSE,
    TGT_SESSION,
    TGT_CAL,
    TGT_TABLE
  } win_target_e;

  // Register behind a table entry
  typedef enum logic [1:0] {
    KIND_RX_CAL,
    KIND_MAP_CTRL,
    KIND_MAP_SIZE
  } table_kind_e;

  localparam int unsigned MAP_INDEX_W = $clog2(NUM_TONE_MAPS);
  localparam int unsigned CAL_INDEX_W = $clog2(CAL_ENTRIES);

  typedef struct packed {
    logic hit;
    logic refuse;
    win_target_e target;
    win_op_e op;
    logic [WIN_AW-1:0] addr;
  } win_sel_t;

  typedef enum logic [1:0] {
    WIN_IDLE,
    WIN_HOLD,
    WIN_REQ
  } win_state_e;

  // Decode a window access
  function automatic win_sel_t win_decode(logic [ADDR_W-1:2] word, logic is_write);
    win_sel_t sel;
    sel.hit = 1'b1;
    sel.refuse = 1'b0;
    sel.target = TGT_TONE;
    sel.op = is_write ? WIN_WRITE : WIN_READ;
    sel.addr = '0;
    if (word[15:11] == WIN_TONE_BASE[15:11]) begin
      sel.addr = WIN_AW'(word[10:2]);
    end else if (word[15:11] == WIN_PULSE_BASE[15:11]) begin
      sel.target = TGT_PULSE;
      sel.addr   = WIN_AW'(word[10:2]);
    end else if (word[15:13] == WIN_SESSION_BASE[15:13]) begin
      sel.target = TGT_SESSION;
      sel.addr   = WIN_AW'(word[12:2]);
      sel.refuse = 9'(word[12:5]) >= 9'(NUM_SESSIONS);
    end else if (word[15:6] == REG_TX_CAL[15:6]) begin
      sel.target = TGT_CAL;
      sel.addr   = WIN_AW'(word[5:2]);
    end else if (word[15:6] == REG_RX_CAL[15:6]) begin
      sel.target = TGT_TABLE;
      sel.addr = WIN_AW'({KIND_RX_CAL, TBL_AW'(TBL_RX_CAL_BASE) + TBL_AW'(word[CAL_INDEX_W+1:2])});
    end else if (word[15:6] == REG_MAP_CTRL[15:6]) begin
      sel.target = TGT_TABLE;
      sel.addr = WIN_AW'({
        word[2] ? KIND_MAP_SIZE : KIND_MAP_CTRL,
        TBL_AW'(TBL_MAP_BASE) + TBL_AW'(word[MAP_INDEX_W+2:3])
      });
    end else if (word[15:10] == WIN_ACTION_BASE[15:10]) begin
      sel.target = TGT_SESSION;
      sel.op     = WIN_ACTION;
      sel.addr   = WIN_AW'({word[9:2], 3'b000});
      sel.refuse = !is_write || 9'(word[9:2]) >= 9'(NUM_SESSIONS);
    end else begin
      sel.hit = 1'b0;
    end
    return sel;
  endfunction

  // Address, data and read holding registers
  logic aw_full_q;
  reg_addr_t aw_addr_q;
  logic w_full_q;
  logic [DATA_W-1:0] w_data_q;
  logic [3:0] w_strb_q;
  logic ar_full_q;
  reg_addr_t ar_addr_q;
  logic b_valid_q;
  logic [1:0] b_resp_q;
  logic r_valid_q;
  logic [1:0] r_resp_q;
  logic [DATA_W-1:0] r_data_n_q;

  // Window engine
  win_state_e win_state_q;
  logic win_write_q;
  win_target_e win_target;
  win_op_e win_op;
  logic [WIN_AW-1:0] win_addr;
  logic [DATA_W-1:0] win_wdata;
  logic [3:0] win_wstrb;
  logic win_request;

  logic win_busy;
  logic win_ack;
  logic win_err;
  logic [DATA_W-1:0] win_rdata;
  logic win_done;

  win_sel_t wsel;
  win_sel_t rsel;
  logic wr_ready;
  logic wr_reg;
  logic wr_refused;
  logic wr_win_want;
  logic rd_ready;
  logic rd_reg;
  logic rd_refused;
  logic rd_win_want;
  logic start_write;
  logic start_read;

  logic reg_wr_err;
  logic [DATA_W-1:0] reg_rd_data;
  logic reg_rd_err;
  logic reg_rd_wait;

  assign s_axil_awready = rst_n && !aw_full_q;
  assign s_axil_wready = rst_n && !w_full_q;
  assign s_axil_arready = rst_n && !ar_full_q;
  assign s_axil_bvalid = rst_n && b_valid_q;
  assign s_axil_bresp = b_resp_q;
  assign s_axil_rvalid = rst_n && r_valid_q;
  assign s_axil_rresp = r_resp_q;
  assign s_axil_rdata = ~r_data_n_q;

  assign wsel = win_decode(aw_addr_q[ADDR_W-1:2], 1'b1);
  assign rsel = win_decode(ar_addr_q[ADDR_W-1:2], 1'b0);

  // Execute writes: registers at once, windows through the engine
  assign wr_ready = aw_full_q && w_full_q && !b_valid_q && !(win_busy && win_write_q);
  assign wr_reg = wr_ready && !wsel.hit;
  // The calibration tables take byte strobes like a register, the other windows full words only
  logic wr_strobed;

  assign wr_strobed = wsel.target == TGT_CAL || wsel.target == TGT_TABLE;
  assign wr_refused = wr_ready && wsel.hit && (wsel.refuse || (w_strb_q != 4'hF && !wr_strobed));
  assign wr_win_want = wr_ready && wsel.hit && !wsel.refuse && (w_strb_q == 4'hF || wr_strobed);

  // Execute reads the same way
  assign rd_ready = ar_full_q && !r_valid_q && !(win_busy && !win_write_q);
  assign rd_reg = rd_ready && !rsel.hit && !reg_rd_wait;
  assign rd_refused = rd_ready && rsel.hit && rsel.refuse;
  assign rd_win_want = rd_ready && rsel.hit && !rsel.refuse;

  // Start one window access at a time, writes first
  assign start_write = win_state_q == WIN_IDLE && wr_win_want;
  assign start_read = win_state_q == WIN_IDLE && !wr_win_want && rd_win_want;
  assign win_busy = win_state_q != WIN_IDLE;
  assign win_done = win_state_q == WIN_REQ && win_ack;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_full_q <= 1'b0;
      w_full_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_awvalid && s_axil_awready) begin
        aw_full_q <= 1'b1;
      end
      if (s_axil_wvalid && s_axil_wready) begin
        w_full_q <= 1'b1;
      end
      if (s_axil_bvalid && s_axil_bready) begin
        b_valid_q <= 1'b0;
      end
      if (wr_reg || wr_refused || (win_done && win_write_q)) begin
        aw_full_q <= 1'b0;
        w_full_q  <= 1'b0;
        b_valid_q <= 1'b1;
        if (wr_reg) begin
          b_resp_q <= reg_wr_err ? RESP_SLVERR : RESP_OKAY;
        end else if (wr_refused) begin
          b_resp_q <= RESP_SLVERR;
        end else begin
          b_resp_q <= win_err ? RESP_SLVERR : RESP_OKAY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) begin
      aw_addr_q <= {s_axil_awaddr[ADDR_W-1:2], 2'b00};
    end
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_q <= s_axil_wdata;
      w_strb_q <= s_axil_wstrb;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_full_q <= 1'b0;
      r_valid_q <= 1'b0;
      r_resp_q  <= RESP_OKAY;
    end else begin
      if (s_axil_arvalid && s_axil_arready) begin
        ar_full_q <= 1'b1;
      end
      if (s_axil_rvalid && s_axil_rready) begin
        r_valid_q <= 1'b0;
      end
      if (rd_reg || rd_refused || (win_done && !win_write_q)) begin
        ar_full_q <= 1'b0;
        r_valid_q <= 1'b1;
        if (rd_reg) begin
          r_resp_q <= reg_rd_err ? RESP_SLVERR : RESP_OKAY;
        end else if (rd_refused || win_err) begin
          r_resp_q <= RESP_SLVERR;
        end else begin
          r_resp_q <= RESP_OKAY;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) begin
      ar_addr_q <= {s_axil_araddr[ADDR_W-1:2], 2'b00};
    end
    // Keep the read data inverted, so that the flops drive the port without an inverter
    if (rd_reg) begin
      r_data_n_q <= ~reg_rd_data;
    end else if (rd_refused || (win_done && !win_write_q)) begin
      r_data_n_q <= win_err || rd_refused ? '1 : ~win_rdata;
    end
  end

  // Window requests wait for the initialization sweep to end, except those of the
  // calibration tables, which the sweep does not touch. The host's own table waits for its
  // own clear instead.
  win_target_e start_target;

  assign start_target = start_write ? wsel.target : rsel.target;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      win_state_q <= WIN_IDLE;
      win_write_q <= 1'b0;
    end else begin
      unique case (win_state_q)
        WIN_IDLE: begin
          if (start_write || start_read) begin
            win_state_q <= (sweep_busy && start_target != TGT_CAL && start_target != TGT_TABLE) ?
                WIN_HOLD : WIN_REQ;
            win_write_q <= start_write;
          end
        end
        WIN_HOLD: begin
          if (!sweep_busy) begin
            win_state_q <= WIN_REQ;
          end
        end
        WIN_REQ: begin
          if (win_ack) begin
            win_state_q <= WIN_IDLE;
          end
        end
        default: win_state_q <= WIN_IDLE;
      endcase
    end
  end

  // The holding registers keep the access until it completes, so the request is decoded from
  // them. A read drives zero data and strobes, because a write's W beat can arrive while it waits.
  assign win_target = win_write_q ? wsel.target : rsel.target;
  assign win_op = win_write_q ? wsel.op : rsel.op;
  assign win_addr = win_write_q ? wsel.addr : rsel.addr;
  assign win_wdata = win_write_q ? w_data_q : '0;
  assign win_wstrb = win_write_q ? w_strb_q : '0;
  assign win_request = rst_n && win_state_q == WIN_REQ;

  assign tone_win.req = win_request && win_target == TGT_TONE;
  assign pulse_win.req = win_request && win_target == TGT_PULSE;
  assign sess_win.req = win_request && win_target == TGT_SESSION;
  assign tone_win.op = win_op;
  assign pulse_win.op = win_op;
  assign sess_win.op = win_op;
  assign tone_win.addr = win_addr;
  assign pulse_win.addr = win_addr;
  assign sess_win.addr = win_addr;
  assign tone_win.wdata = win_wdata;
  assign pulse_win.wdata = win_wdata;
  assign sess_win.wdata = win_wdata;

  assign cal_win.req = win_request && win_target == TGT_CAL;
  assign cal_win.write = win_write_q;
  assign cal_win.index = win_addr[$clog2(CAL_ENTRIES)-1:0];
  assign cal_win.wdata = win_wdata[CAL_W-1:0];
  assign cal_win.wstrb = win_wstrb[1:0];

  // Calibration and tone-map table
  function automatic logic [TBL_DW-1:0] table_word(table_kind_e kind, logic [DATA_W-1:0] value);
    tone_map_cfg_t map;
    map = '0;
    unique case (kind)
      KIND_MAP_CTRL: begin
        map.valid = value[MAP_VALID_BIT];
        map.log2n = value[MAP_LOG2N_LSB+:LOG2N_W];
        map.base  = value[MAP_BASE_LSB+:TONE_CODE_AW];
      end
      KIND_MAP_SIZE: begin
        map.tone_count = value[MAP_TONES_LSB+:IDX_W+1];
        map.taper_len  = value[MAP_TAPER_LSB+:IDX_W];
      end
      default: return TBL_DW'(value[CAL_W-1:0]);
    endcase
    return TBL_DW'(map);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the spare bits above a descriptor
  function automatic logic [DATA_W-1:0] table_register(table_kind_e kind, logic [TBL_DW-1:0] word);
    tone_map_cfg_t map;
    logic [DATA_W-1:0] value;
    map   = tone_map_cfg_t'(word[$bits(tone_map_cfg_t)-1:0]);
    value = '0;
    unique case (kind)
      KIND_MAP_CTRL: begin
        value[MAP_VALID_BIT] = map.valid;
        value[MAP_LOG2N_LSB+:LOG2N_W] = map.log2n;
        value[MAP_BASE_LSB+:TONE_CODE_AW] = map.base;
      end
      KIND_MAP_SIZE: begin
        value[MAP_TONES_LSB+:IDX_W+1] = map.tone_count;
        value[MAP_TAPER_LSB+:IDX_W]   = map.taper_len;
      end
      default: value[CAL_W-1:0] = word[CAL_W-1:0];
    endcase
    return value;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  table_kind_e table_kind;
  logic [TBL_AW-1:0] table_index;
  logic [DATA_W-1:0] table_strobes;
  logic [TBL_DW-1:0] table_wdata;
  logic [TBL_DW-1:0] table_wmask;
  logic table_ack;
  logic [TBL_DW-1:0] table_rdata;
  /* verilator lint_off UNUSEDSIGNAL */  // the clear shows only in the bound checker
  logic table_sweeping;
  /* verilator lint_on UNUSEDSIGNAL */

  assign table_kind = table_kind_e'(win_addr[TBL_AW+:2]);
  assign table_index = win_addr[TBL_AW-1:0];
  assign table_strobes = {
    {8{win_wstrb[3]}}, {8{win_wstrb[2]}}, {8{win_wstrb[1]}}, {8{win_wstrb[0]}}
  };
  assign table_wdata = table_word(table_kind, win_wdata);
  assign table_wmask = table_word(table_kind, table_strobes);

  swr_host_table u_table (
      .clk       (clk),
      .rst_n     (rst_n),
      .admit     (tbl_admit),
      .toa       (tbl_toa),
      .detect    (tbl_detect),
      .refine    (tbl_refine),
      .host_req  (win_request && win_target == TGT_TABLE),
      .host_write(win_write_q),
      .host_index(table_index),
      .host_wdata(table_wdata),
      .host_wmask(table_wmask),
      .host_ack  (table_ack),
      .host_rdata(table_rdata),
      .sweeping  (table_sweeping)
  );

  always_comb begin
    unique case (win_target)
      TGT_PULSE: begin
        win_ack   = pulse_win.ack;
        win_err   = pulse_win.err;
        win_rdata = pulse_win.rdata;
      end
      TGT_SESSION: begin
        win_ack   = sess_win.ack;
        win_err   = sess_win.err;
        win_rdata = sess_win.rdata;
      end
      TGT_CAL: begin
        win_ack   = cal_win.ack;
        win_err   = 1'b0;
        win_rdata = DATA_W'(cal_win.rdata);
      end
      TGT_TABLE: begin
        win_ack   = table_ack;
        win_err   = 1'b0;
        win_rdata = table_register(table_kind, table_rdata);
      end
      default: begin
        win_ack   = tone_win.ack;
        win_err   = tone_win.err;
        win_rdata = tone_win.rdata;
      end
    endcase
  end

  // Records and result space
  logic offer_valid;
  logic store_copy;
  logic store_take;
  /* verilator lint_off UNUSEDSIGNAL */  // AP-full checks it in the bound checker only
  logic rec_push;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [REC_W-1:0] rec_data;
  logic acc_exchange;
  integ_t acc_integrity;
  logic acc_summary;
  logic delivered;
  logic [COUNT_W-1:0] room;
  logic [COUNT_W-1:0] store_held;
  logic [COUNT_W-1:0] reserved;
  logic [CREDIT_W-1:0] space;
  logic [15:0] res_held;

  swr_host_records #(
      .HAS_AVG (HAS_AVG),
      .CREDIT_W(CREDIT_W),
      .COUNT_W (COUNT_W)
  ) u_records (
      .clk              (clk),
      .rst_n            (rst_n),
      .xrec_valid       (xrec.valid),
      .xrec_ready       (xrec.ready),
      .xrec_data        (xrec.data),
      .srec_valid       (srec.valid),
      .srec_ready       (srec.ready),
      .srec_data        (srec.data),
      .offer_valid      (offer_valid),
      .store_copy       (store_copy),
      .store_take       (store_take),
      .rec_push         (rec_push),
      .rec_data         (rec_data),
      .acc_exchange     (acc_exchange),
      .acc_integrity    (acc_integrity),
      .acc_summary      (acc_summary),
      .xrec_done_valid  (xrec_done_valid),
      .xrec_done_session(xrec_done_session),
      .xrec_done_token  (xrec_done_token),
      .room             (room),
      .held             (store_held),
      .reserve_valid    (credit.reserve_valid),
      .reserve_count    (credit.reserve_count),
      .unreserve_valid  (credit.unreserve_valid),
      .unreserve_count  (credit.unreserve_count),
      .reserved         (reserved),
      .space            (space)
  );

  assign credit.space = space;

  // Result store, FIFO or ring
  logic [15:0] fifo_records;
  logic [2:0] fifo_word;
  logic fifo_out_valid;
  logic [31:0] fifo_data;
  // AP-full leaves the FIFO pop unused and AP-lite the ring controls
  /* verilator lint_off UNUSEDSIGNAL */
  logic fifo_pop;
  logic ring_enable;
  logic [63:0] ring_base;
  logic [RING_IDX_W-1:0] ring_mask;
  logic [RING_IDX_W-1:0] ring_rd_index;
  logic [3:0] ring_cache;
  logic [2:0] ring_prot;
  logic ring_index_load;
  logic [RING_IDX_W-1:0] ring_index_value;
  logic ring_error_clear;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [RING_IDX_W-1:0] ring_wr_index;
  logic ring_error;
  logic ring_idle;
  logic [1:0] ring_bresp;
  logic ring_error_rsp;
  logic ring_stray;
  logic ring_idle_event;

  if (HAS_RING) begin : g_ring
    localparam int unsigned HELD_W = $clog2(RING_BURSTS) + 1;
    logic [HELD_W-1:0] held;
    logic [RING_IDX_W-1:0] ring_room;

    swr_host_ring #(
        .BURSTS(RING_BURSTS)
    ) u_ring (
        .clk          (clk),
        .rst_n        (rst_n),
        .offer        (offer_valid),
        .offer_data   (rec_data),
        .copy         (store_copy),
        .take         (store_take),
        .held         (held),
        .enable       (ring_enable),
        .base         (ring_base),
        .mask         (ring_mask),
        .rd_index     (ring_rd_index),
        .cache        (ring_cache),
        .prot         (ring_prot),
        .index_load   (ring_index_load),
        .index_value  (ring_index_value),
        .error_clear  (ring_error_clear),
        .wr_index     (ring_wr_index),
        .room         (ring_room),
        .error        (ring_error),
        .idle         (ring_idle),
        .last_bresp   (ring_bresp),
        .delivered    (delivered),
        .error_rsp    (ring_error_rsp),
        .stray        (ring_stray),
        .idle_event   (ring_idle_event),
        .m_axi_awaddr (m_axi_awaddr),
        .m_axi_awlen  (m_axi_awlen),
        .m_axi_awsize (m_axi_awsize),
        .m_axi_awburst(m_axi_awburst),
        .m_axi_awcache(m_axi_awcache),
        .m_axi_awprot (m_axi_awprot),
        .m_axi_awvalid(m_axi_awvalid),
        .m_axi_awready(m_axi_awready),
        .m_axi_wdata  (m_axi_wdata),
        .m_axi_wstrb  (m_axi_wstrb),
        .m_axi_wlast  (m_axi_wlast),
        .m_axi_wvalid (m_axi_wvalid),
        .m_axi_wready (m_axi_wready),
        .m_axi_bresp  (m_axi_bresp),
        .m_axi_bvalid (m_axi_bvalid),
        .m_axi_bready (m_axi_bready)
    );

    // Ring size minus one minus the ring occupancy, while the ring runs
    assign room = (ring_enable && !ring_error) ? COUNT_W'(ring_room) : '0;
    assign store_held = COUNT_W'(held);
    assign res_held = 16'(held);
    assign fifo_records = '0;
    assign fifo_word = '0;
    assign fifo_out_valid = 1'b0;
    assign fifo_data = '0;

  end else begin : g_fifo
    localparam int unsigned HELD_W = $clog2(FIFO_RECORDS + 1);
    logic [HELD_W-1:0] held;
    logic [HELD_W-1:0] records;

    swr_host_fifo #(
        .RECORDS(FIFO_RECORDS)
    ) u_fifo (
        .clk       (clk),
        .rst_n     (rst_n),
        .offer     (offer_valid),
        .offer_data(rec_data),
        .copy      (store_copy),
        .take      (store_take),
        .held      (held),
        .delivered (delivered),
        .pop       (fifo_pop),
        .records   (records),
        .word_index(fifo_word),
        .out_valid (fifo_out_valid),
        .out_data  (fifo_data)
    );

    assign room = COUNT_W'(FIFO_RECORDS);
    assign store_held = COUNT_W'(held);
    assign res_held = 16'(held);
    assign fifo_records = 16'(records);
    assign ring_wr_index = '0;
    assign ring_error = 1'b0;
    assign ring_idle = 1'b1;
    assign ring_bresp = '0;
    assign ring_error_rsp = 1'b0;
    assign ring_stray = 1'b0;
    assign ring_idle_event = 1'b0;
    assign m_axi_awaddr = '0;
    assign m_axi_awlen = '0;
    assign m_axi_awsize = '0;
    assign m_axi_awburst = '0;
    assign m_axi_awcache = '0;
    assign m_axi_awprot = '0;
    assign m_axi_awvalid = 1'b0;
    assign m_axi_wdata = '0;
    assign m_axi_wstrb = '0;
    assign m_axi_wlast = 1'b0;
    assign m_axi_wvalid = 1'b0;
    assign m_axi_bready = 1'b0;
  end

  // Registers
  swr_host_regs #(
      .NUM_CHAINS  (NUM_CHAINS),
      .LOG2N_MAX   (LOG2N_MAX),
      .NUM_SESSIONS(NUM_SESSIONS),
      .HAS_INIT    (HAS_INIT),
      .HAS_AVG     (HAS_AVG),
      .HAS_RING    (HAS_RING),
      .CREDIT_W    (CREDIT_W),
      .COUNT_W     (COUNT_W)
  ) u_regs (
      .clk             (clk),
      .rst_n           (rst_n),
      .wr_en           (wr_reg),
      .wr_addr         (aw_addr_q),
      .wr_data         (w_data_q),
      .wr_strb         (w_strb_q),
      .wr_err          (reg_wr_err),
      .rd_try          (rd_ready && !rsel.hit),
      .rd_en           (rd_reg),
      .rd_addr         (ar_addr_q),
      .rd_data         (reg_rd_data),
      .rd_err          (reg_rd_err),
      .rd_wait         (reg_rd_wait),
      .cfg             (cfg),
      .irq             (irq),
      .time_now        (time_now),
      .time_epoch      (time_epoch),
      .sweep_busy      (sweep_busy),
      .win_busy        (win_busy),
      .tb_cnt_event    (tb_cnt_event),
      .ingest_cnt_event(ingest_cnt_event),
      .match_cnt_event (match_cnt_event),
      .avg_cnt_event   (avg_cnt_event),
      .space           (space),
      .reserved        (reserved),
      .res_held        (res_held),
      .acc_exchange    (acc_exchange),
      .acc_integrity   (acc_integrity),
      .acc_summary     (acc_summary),
      .delivered       (delivered),
      .fifo_records    (fifo_records),
      .fifo_word       (fifo_word),
      .fifo_out_valid  (fifo_out_valid),
      .fifo_data       (fifo_data),
      .fifo_pop        (fifo_pop),
      .ring_enable     (ring_enable),
      .ring_base       (ring_base),
      .ring_mask       (ring_mask),
      .ring_rd_index   (ring_rd_index),
      .ring_cache      (ring_cache),
      .ring_prot       (ring_prot),
      .ring_index_load (ring_index_load),
      .ring_index_value(ring_index_value),
      .ring_error_clear(ring_error_clear),
      .ring_wr_index   (ring_wr_index),
      .ring_error      (ring_error),
      .ring_idle       (ring_idle),
      .ring_bresp      (ring_bresp),
      .ring_error_rsp  (ring_error_rsp),
      .ring_stray      (ring_stray),
      .ring_idle_event (ring_idle_event)
  );

endmodule
