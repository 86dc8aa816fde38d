// Time base testbench wrapper

module tb_timebase_unit
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  logic [                 15:0] incr_int,
    input  logic [                 31:0] incr_frac,
    input  logic [                 31:0] rate_trim,
    input  logic                         phase_trim_stb,
    input  logic [                 31:0] phase_trim_ps,
    input  logic                         load_stb,
    input  logic [                 47:0] load_value,
    input  logic [CAL_ENTRIES*CAL_W-1:0] tx_cal,
    input  logic [CAL_ENTRIES*CAL_W-1:0] rx_cal,
    output logic                         cal_busy,

    input logic        evt_valid,
    input logic        evt_kind,
    input logic [ 7:0] evt_tag,
    input logic [ 1:0] evt_bw,
    input logic [ 2:0] evt_map,
    input logic [ 1:0] evt_chain,
    input logic [15:0] evt_coarse,
    input logic [15:0] evt_toff,
    input logic [11:0] evt_phase,

    input logic        cfo_valid,
    input logic [ 7:0] cfo_tag,
    input logic [23:0] cfo_hz,

    input  logic [ 7:0] lookup_tag,
    output logic        lookup_hit,
    input  logic        param_req,
    input  logic [ 7:0] param_tag,
    output logic        param_gnt,
    output logic        param_live,
    output logic [ 1:0] param_bw,
    output logic [ 2:0] param_map,
    output logic [ 1:0] param_chains_m1,
    output logic [15:0] param_toff,
    input  logic        mark_valid,
    input  logic [ 7:0] mark_tag,
    input  logic [ 3:0] mark_status,

    input  logic        req_valid,
    output logic        req_ready,
    input  logic [ 1:0] req_op,
    input  logic [ 7:0] req_tag,
    input  logic [ 3:0] req_slot,
    output logic        rsp_valid,
    input  logic        rsp_ready,
    output logic [ 3:0] rsp_slot,
    output logic [ 7:0] rsp_tag,
    output logic [ 3:0] rsp_status,
    output logic [47:0] rsp_stamp,
    output logic [ 3:0] rsp_epoch,
    output logic [23:0] rsp_cfo,
    output logic [ 7:0] rsp_snr,
    output logic [ 7:0] rsp_los,
    output logic [ 7:0] rsp_flags,
    output logic [ 1:0] rsp_chain,
    output logic [ 3:0] rsp_integrity,

    input  logic        res_valid,
    output logic        res_ready,
    input  logic [ 7:0] res_tag,
    input  logic        res_ok,
    input  logic [ 1:0] res_chain,
    input  logic [22:0] res_fp_pos,
    input  logic [ 7:0] res_snr,
    input  logic [ 7:0] res_los,
    input  logic [ 7:0] res_flags,
    input  logic [ 3:0] res_integrity,

    output logic        path_release,
    output logic [47:0] time_now,
    output logic [ 3:0] epoch_now,
    output logic [31:0] cnt_meas_done,
    output logic [31:0] cnt_meas_invalid,
    output logic [31:0] cnt_evict,
    output logic [31:0] cnt_claim_lost,
    output logic [31:0] cnt_orphan
);

  tb_cfg_t  cfg;
  phy_evt_t evt;
  phy_cfo_t cfo;

  // Pack the configuration
  always_comb begin
    cfg.incr_int       = incr_int;
    cfg.incr_frac      = incr_frac;
    cfg.rate_trim      = rate_trim;
    cfg.phase_trim_stb = phase_trim_stb;
    cfg.phase_trim_ps  = phase_trim_ps;
    cfg.load_stb       = load_stb;
    cfg.load_value     = load_value;
    evt.kind           = evt_kind_e'(evt_kind);
    evt.tag            = evt_tag;
    evt.bw             = bw_e'(evt_bw);
    evt.tone_map       = evt_map;
    evt.chain_field    = evt_chain;
    evt.coarse         = evt_coarse;
    evt.toff           = evt_toff;
    evt.phase          = evt_phase;
    cfo.tag            = cfo_tag;
    cfo.cfo_hz         = cfo_hz;
  end

  // RX calibration behind its read port
  swr_tbl_rd_if cal_rd (
      .clk  (clk),
      .rst_n(rst_n)
  );

  tb_cal_store u_cal_store (
      .clk   (clk),
      .rst_n (rst_n),
      .rx_cal(rx_cal),
      .port  (cal_rd.store)
  );

  // Load the TX calibration table through its port whenever the input differs from what was
  // written, one entry at a time
  swr_cal_if cal_if (
      .clk  (clk),
      .rst_n(rst_n)
  );

  logic [CAL_ENTRIES-1:0][CAL_W-1:0] tx_cal_loaded;
  logic [CAL_ENTRIES-1:0][CAL_W-1:0] tx_cal_wanted;
  logic cal_req;
  logic [$clog2(CAL_ENTRIES)-1:0] cal_index;

  assign tx_cal_wanted = tx_cal;
  assign cal_if.req = cal_req;
  assign cal_if.write = 1'b1;
  assign cal_if.index = cal_index;
  assign cal_if.wdata = tx_cal_wanted[cal_index];
  assign cal_if.wstrb = 2'b11;
  assign cal_busy = cal_req || (tx_cal_loaded != tx_cal_wanted);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tx_cal_loaded <= '0;
      cal_req <= 1'b0;
      cal_index <= '0;
    end else if (cal_req) begin
      if (cal_if.ack) begin
        tx_cal_loaded[cal_index] <= tx_cal_wanted[cal_index];
        cal_req <= 1'b0;
      end
    end else begin
      for (int entry = CAL_ENTRIES - 1; entry >= 0; entry--) begin
        if (tx_cal_loaded[entry] != tx_cal_wanted[entry]) begin
          cal_req   <= 1'b1;
          cal_index <= entry[$clog2(CAL_ENTRIES)-1:0];
        end
      end
    end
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

  // Connect the lookup and marks
  assign meas_if.lookup_tag  = lookup_tag;
  assign lookup_hit          = meas_if.lookup_hit;
  assign meas_if.param_req   = param_req;
  assign meas_if.param_tag   = param_tag;
  assign param_gnt           = meas_if.param_gnt;
  assign param_live          = meas_if.param_live;
  assign param_bw            = meas_if.param_bw;
  assign param_map           = meas_if.param_map;
  assign param_chains_m1     = meas_if.param_chains_m1;
  assign param_toff          = meas_if.param_toff;
  assign meas_if.mark_valid  = mark_valid;
  assign meas_if.mark_tag    = mark_tag;
  assign meas_if.mark_status = meas_status_e'(mark_status);

  // Connect the joins
  assign join_if.req_valid   = req_valid;
  // The cast always succeeds on two bits, so no latch is formed
  /* verilator lint_off LATCH */
  always_comb void'($cast(join_if.req_op, req_op));
  /* verilator lint_on LATCH */
  assign join_if.req_tag   = req_tag;
  assign join_if.req_slot  = req_slot;
  assign req_ready         = join_if.req_ready;
  assign rsp_valid         = join_if.rsp_valid;
  assign join_if.rsp_ready = rsp_ready;
  assign rsp_slot          = join_if.rsp.slot;
  assign rsp_tag           = join_if.rsp.tag;
  assign rsp_status        = join_if.rsp.status;
  assign rsp_stamp         = join_if.rsp.stamp;
  assign rsp_epoch         = join_if.rsp.epoch;
  assign rsp_cfo           = join_if.rsp.cfo_hz;
  assign rsp_snr           = join_if.rsp.snr;
  assign rsp_los           = join_if.rsp.los_ratio;
  assign rsp_flags         = join_if.rsp.flags;
  assign rsp_chain         = join_if.rsp.chain;
  assign rsp_integrity     = join_if.rsp.integrity;

  // Connect the results
  always_comb begin
    result_if.valid = res_valid;
    result_if.data = '0;
    result_if.data.tag = res_tag;
    result_if.data.valid = res_ok;
    result_if.data.chain = res_chain;
    result_if.data.fp_pos = res_fp_pos;
    result_if.data.snr = res_snr;
    result_if.data.los_ratio = res_los;
    result_if.data.flags = res_flags;
    result_if.data.integrity = res_integrity;
  end
  assign res_ready = result_if.ready;

  tb_cnt_evt_t cnt_event;

  swr_timebase u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg          (cfg),
      .cal_rd       (cal_rd),
      .cal_port     (cal_if.store),
      .phy_evt_valid(evt_valid),
      .phy_evt      (evt),
      .phy_cfo_valid(cfo_valid),
      .phy_cfo      (cfo),
      .meas         (meas_if.ftab),
      .matcher      (join_if.ftab),
      .result       (result_if.dst),
      .path_release (path_release),
      .time_now     (time_now),
      .epoch_now    (epoch_now),
      .cnt_event    (cnt_event)
  );

  // Count the outcome events the way the host does, wrapping at 2^32
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_meas_done    <= '0;
      cnt_meas_invalid <= '0;
      cnt_evict        <= '0;
      cnt_claim_lost   <= '0;
      cnt_orphan       <= '0;
    end else begin
      cnt_meas_done    <= cnt_meas_done + 32'(cnt_event.meas_done);
      cnt_meas_invalid <= cnt_meas_invalid + 32'(cnt_event.meas_invalid);
      cnt_evict        <= cnt_evict + 32'(cnt_event.evict);
      cnt_claim_lost   <= cnt_claim_lost + 32'(cnt_event.claim_lost);
      cnt_orphan       <= cnt_orphan + 32'(cnt_event.orphan_cfo) + 32'(cnt_event.orphan_result);
    end
  end

endmodule
