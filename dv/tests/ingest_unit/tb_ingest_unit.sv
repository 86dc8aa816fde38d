// Ingest testbench wrapper with the time base

module tb_ingest_unit
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                  enable,
    input logic [                          15:0] gap_limit,
    input logic [             NUM_TONE_MAPS-1:0] map_valid,
    input logic [     NUM_TONE_MAPS*LOG2N_W-1:0] map_log2n,
    input logic [NUM_TONE_MAPS*TONE_CODE_AW-1:0] map_base,
    input logic [   NUM_TONE_MAPS*(IDX_W+1)-1:0] map_tones,
    input logic [       NUM_TONE_MAPS*IDX_W-1:0] map_taper,

    input logic        tone_valid,
    input logic [31:0] tone_data,
    input logic        tone_sat,
    input logic [ 7:0] tone_tag,
    input logic [ 1:0] tone_chain,
    input logic        tone_last,

    input logic        evt_valid,
    input logic        evt_kind,
    input logic [ 7:0] evt_tag,
    input logic [ 1:0] evt_bw,
    input logic [ 2:0] evt_map,
    input logic [ 1:0] evt_chain,
    input logic [15:0] evt_toff,

    input  logic       req_valid,
    output logic       req_ready,
    input  logic [7:0] req_tag,
    output logic       rsp_valid,
    output logic [7:0] rsp_tag,
    output logic [3:0] rsp_status,

    input logic       res_valid,
    input logic [7:0] res_tag,

    input  logic        win_req,
    input  logic [ 1:0] win_op,
    input  logic [15:0] win_addr,
    input  logic [31:0] win_wdata,
    output logic        win_ack,
    output logic [31:0] win_rdata,
    output logic        win_err,

    output logic        out_valid,
    input  logic        out_ready,
    output logic [15:0] out_re,
    output logic [15:0] out_im,
    output logic [10:0] out_idx,
    output logic        out_last,
    output logic [ 7:0] out_tag,
    output logic [ 1:0] out_chain,
    output logic [ 3:0] out_log2n,
    output logic        out_zoom,
    output logic [ 2:0] out_pass,
    output logic        out_last_chain,
    output logic        out_sat,
    output logic [15:0] out_peak,

    output logic       best_valid,
    output logic [1:0] best_chain,
    input  logic       replay_valid,
    output logic       replay_ready,
    input  logic [2:0] replay_pass,
    output logic       pass_done,

    output logic        grant,
    input  logic        cmul_valid,
    input  logic [17:0] cmul_a_re,
    input  logic [17:0] cmul_a_im,
    input  logic [17:0] cmul_b_re,
    input  logic [17:0] cmul_b_im,
    output logic        cmul_out_valid,
    output logic [36:0] cmul_p_re,
    output logic [36:0] cmul_p_im,

    output logic            abort,
    output logic            busy,
    output logic            path_release,
    output logic [7*32-1:0] drop_count,
    output logic [    31:0] cnt_mark_lost,
    output logic [     9:0] backlog_level,
    output logic [     9:0] backlog_high,
    output logic            chain_valid,
    output logic [     1:0] chain_index,
    output logic [    35:0] chain_energy,
    output logic [    15:0] chain_peak,
    output logic            chain_sat
);

  ingest_cfg_t cfg;
  tb_cfg_t tb_cfg;
  phy_evt_t evt;
  phy_cfo_t cfo;
  tone_user_t user;

  tone_map_cfg_t map_desc[NUM_TONE_MAPS];

  // Pack the configuration and the descriptors
  always_comb begin
    cfg.enable = enable;
    cfg.gap_limit = gap_limit;
    for (int m = 0; m < NUM_TONE_MAPS; m++) begin
      map_desc[m].valid = map_valid[m];
      map_desc[m].log2n = map_log2n[m*LOG2N_W+:LOG2N_W];
      map_desc[m].base = map_base[m*TONE_CODE_AW+:TONE_CODE_AW];
      map_desc[m].tone_count = map_tones[m*(IDX_W+1)+:(IDX_W+1)];
      map_desc[m].taper_len = map_taper[m*IDX_W+:IDX_W];
    end
    tb_cfg = '0;
    tb_cfg.incr_int = 16'd2352;
    evt = '0;
    evt.kind = evt_kind_e'(evt_kind);
    evt.tag = evt_tag;
    evt.bw = bw_e'(evt_bw);
    evt.tone_map = evt_map;
    evt.chain_field = evt_chain;
    evt.toff = evt_toff;
    cfo = '0;
    user.sat = tone_sat;
    user.tag = tone_tag;
    user.chain = tone_chain;
  end

  swr_ftab_meas_if meas_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_ftab_join_if join_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(meas_result_t)
  ) result_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_win_if #(
      .AW(16),
      .DW(32)
  ) win_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cplx_if #(
      .W(16)
  ) out_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_replay_if replay_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_cmul_if cmul_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if map_rd_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_tbl_rd_if cal_rd_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Serve the arrival time's RX calibration reads with zero
  assign cal_rd_if.gnt = cal_rd_if.req;

  always_ff @(posedge clk) begin
    cal_rd_if.rvalid <= rst_n && cal_rd_if.req;
    cal_rd_if.rdata  <= '0;
  end

  // Serve the descriptor reads as the host's table does: granted at once, the word a cycle later
  logic [MAP_W-1:0] map_rd_map;
  assign map_rd_map = MAP_W'(map_rd_if.index - TBL_AW'(TBL_MAP_BASE));
  assign map_rd_if.gnt = map_rd_if.req;

  always_ff @(posedge clk) begin
    map_rd_if.rvalid <= rst_n && map_rd_if.req;
    map_rd_if.rdata  <= TBL_DW'(map_desc[map_rd_map]);
  end

  // Claims by tag and results that release the path
  assign join_if.req_valid = req_valid;
  assign join_if.req_op = join_if.JOIN_CLAIM_RX;
  assign join_if.req_tag = req_tag;
  assign join_if.req_slot = '0;
  assign join_if.rsp_ready = 1'b1;
  assign req_ready = join_if.req_ready;
  assign rsp_valid = join_if.rsp_valid;
  assign rsp_tag = join_if.rsp.tag;
  assign rsp_status = join_if.rsp.status;

  always_comb begin
    result_if.valid = res_valid;
    result_if.data = '0;
    result_if.data.tag = res_tag;
  end

  // Window
  assign win_if.req = win_req;
  assign win_if.op = win_op_e'(win_op);
  assign win_if.addr = win_addr;
  assign win_if.wdata = win_wdata;
  assign win_ack = win_if.ack;
  assign win_rdata = win_if.rdata;
  assign win_err = win_if.err;

  // Samples to the IFFT
  assign out_valid = out_if.valid;
  assign out_if.ready = out_ready;
  assign out_re = out_if.re;
  assign out_im = out_if.im;
  assign out_idx = out_if.idx;
  assign out_last = out_if.last;
  assign out_tag = out_if.info.tag;
  assign out_chain = out_if.info.chain;
  assign out_log2n = out_if.info.log2n;
  assign out_zoom = out_if.info.zoom;
  assign out_pass = out_if.info.zoom_pass;
  assign out_last_chain = out_if.info.last_chain;
  assign out_sat = out_if.info.sat;
  assign out_peak = out_if.info.peak;

  // Replay and multiplier
  assign best_valid = replay_if.best_valid;
  assign best_chain = replay_if.best_chain;
  assign replay_if.req_valid = replay_valid;
  assign replay_if.req_pass = replay_pass;
  assign replay_if.req_center = '0;
  assign replay_ready = replay_if.req_ready;
  assign pass_done = replay_if.pass_done;
  assign grant = cmul_if.grant;
  assign cmul_if.in_valid = cmul_valid;
  assign cmul_if.a_re = cmul_a_re;
  assign cmul_if.a_im = cmul_a_im;
  assign cmul_if.b_re = cmul_b_re;
  assign cmul_if.b_im = cmul_b_im;
  assign cmul_out_valid = cmul_if.out_valid;
  assign cmul_p_re = cmul_if.p_re;
  assign cmul_p_im = cmul_if.p_im;

  /* verilator lint_off UNUSEDSIGNAL */  // the time base outputs that this test does not read
  logic [47:0] time_now;
  logic [3:0] epoch_now;
  tb_cnt_evt_t tb_events;
  ingest_cnt_evt_t cnt_event;
  /* verilator lint_on UNUSEDSIGNAL */

  // The TX calibration table stays at zero, so its port is never used
  swr_cal_if cal_if (
      .clk  (clk),
      .rst_n(rst_n)
  );
  assign cal_if.req   = 1'b0;
  assign cal_if.write = 1'b0;
  assign cal_if.index = '0;
  assign cal_if.wdata = '0;
  assign cal_if.wstrb = '0;

  swr_timebase u_timebase (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (tb_cfg),
      .cal_rd       (cal_rd_if.client),
      .cal_port     (cal_if.store),
      .phy_evt_valid(evt_valid),
      .phy_evt      (evt),
      .phy_cfo_valid(1'b0),
      .phy_cfo      (cfo),
      .meas         (meas_if.ftab),
      .matcher      (join_if.ftab),
      .result       (result_if.dst),
      .path_release (path_release),
      .time_now     (time_now),
      .epoch_now    (epoch_now),
      .cnt_event    (tb_events)
  );

  swr_ingest #(
      .NUM_CHAINS(4),
      .LOG2N_MAX (11),
      .BW_MAX    (2)
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .tone_valid   (tone_valid),
      .tone_data    (tone_data),
      .tone_user    (user),
      .tone_last    (tone_last),
      .ftab         (meas_if.client),
      .map_rd       (map_rd_if.client),
      .win          (win_if.unit),
      .out          (out_if.src),
      .replay       (replay_if.ingest),
      .cmul         (cmul_if.owner),
      .path_release (path_release),
      .abort        (abort),
      .busy         (busy),
      .cnt_event    (cnt_event),
      .backlog_level(backlog_level),
      .backlog_high (backlog_high),
      .chain_valid  (chain_valid),
      .chain_index  (chain_index),
      .chain_energy (chain_energy),
      .chain_peak   (chain_peak),
      .chain_sat    (chain_sat)
  );

  // Count drops and lost marks the way the host does, wrapping at 2^32
  logic [6:0][31:0] drop_value;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drop_value    <= '0;
      cnt_mark_lost <= '0;
    end else begin
      for (int cause = 0; cause < MEAS_DROP_CAUSES; cause++) begin
        drop_value[cause] <= drop_value[cause] + 32'(cnt_event.drop[cause]);
      end
      cnt_mark_lost <= cnt_mark_lost + 32'(cnt_event.mark_lost[0]) + 32'(cnt_event.mark_lost[1]);
    end
  end

  assign drop_count = drop_value;

endmodule
