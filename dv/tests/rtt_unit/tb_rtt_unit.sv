// Averaging unit test wrapper

module tb_rtt_unit
  import swr_pkg::*;
  import swr_cfg_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ 7:0] trim_frac,
    input logic [31:0] carrier_recip,
    input logic        floor_en,
    input logic [31:0] floor_ps,

    input  logic       claim_valid,
    output logic       claim_ready,
    output logic [2:0] claim_slot,
    input  logic       free_valid,
    input  logic [2:0] free_slot,

    input logic        open_valid,
    input logic [ 7:0] open_session,
    input logic [ 3:0] open_gen,
    input logic        open_role,
    input logic        open_retry,
    input logic [15:0] open_burst_seq,
    input logic [ 5:0] open_exchanges,
    input logic [ 2:0] open_avg_slot,

    input logic       out_valid,
    input logic       out_ready,
    input logic [7:0] out_session,
    input logic [3:0] out_gen,
    input logic [1:0] out_kind,
    input logic       abort_valid,
    input logic       abort_ready,
    input logic [7:0] abort_session,
    input logic       credit_valid,
    input logic [1:0] credit_count,

    input  logic        xin_valid,
    output logic        xin_ready,
    input  logic [ 7:0] xin_session,
    input  logic [ 2:0] xin_slot,
    input  logic        xin_stamps_valid,
    input  logic [47:0] xin_t1,
    input  logic [47:0] xin_t2,
    input  logic [47:0] xin_t3,
    input  logic [47:0] xin_t4,
    input  logic [23:0] xin_cfo,
    input  logic [ 3:0] xin_integrity,

    output logic floor_valid,
    output logic floor_flag,

    output logic         sum_valid,
    input  logic         sum_ready,
    output logic [255:0] sum_data,

    output logic [31:0] cnt_bursts,
    output logic [31:0] cnt_orphans
);

  avg_cfg_t cfg;

  assign cfg.trim_frac = trim_frac;
  assign cfg.carrier_recip = carrier_recip;
  assign cfg.rtt_floor_en = floor_en;
  assign cfg.rtt_floor = floor_ps;

  swr_xchg_if xchg (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(avg_xchg_t)
  ) xchg_in (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_vr_if #(
      .T(logic [REC_W-1:0])
  ) summary (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(56),
      .BW(48),
      .RW(56)
  ) mult (
      .clk  (clk),
      .rst_n(rst_n)
  );
  swr_arith_if #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) div (
      .clk  (clk),
      .rst_n(rst_n)
  );

  // Scheduler and matcher side of the exchange control interface
  assign xchg.open_valid = open_valid;
  assign xchg.open_session = open_session;
  assign xchg.open_gen = open_gen;
  assign xchg.open_token = '0;
  assign xchg.open_role = role_e'(open_role);
  assign xchg.open_retry = open_retry;
  assign xchg.open_retries_left = '0;
  assign xchg.open_burst_seq = open_burst_seq;
  assign xchg.open_exchanges = open_exchanges;
  assign xchg.open_avg_slot = open_avg_slot;
  assign xchg.out_valid = out_valid;
  assign xchg.out_ready = out_ready;
  assign xchg.out_session = out_session;
  assign xchg.out_gen = out_gen;
  assign xchg.out_token = '0;
  assign xchg.out_kind = outcome_e'(out_kind);
  assign xchg.out_fu_valid = 1'b0;
  assign xchg.out_fu_t1 = '0;
  assign xchg.out_fu_t4 = '0;
  assign xchg.close_valid = 1'b0;
  assign xchg.close_ready = 1'b0;
  assign xchg.close_session = '0;
  assign xchg.abort_valid = abort_valid;
  assign xchg.abort_ready = abort_ready;
  assign xchg.abort_session = abort_session;
  assign xchg.credit_valid = credit_valid;
  assign xchg.credit_count = credit_count;

  // Exchanges from the matcher
  assign xchg_in.valid = xin_valid;
  assign xchg_in.data = '{
          session: xin_session,
          avg_slot: xin_slot,
          stamps_valid: xin_stamps_valid,
          t1: xin_t1,
          t2: xin_t2,
          t3: xin_t3,
          t4: xin_t4,
          cfo_hz: xin_cfo,
          integrity: xin_integrity
      };
  assign xin_ready = xchg_in.ready;

  assign sum_valid = summary.valid;
  assign sum_data = summary.data;
  assign summary.ready = sum_ready;

  avg_cnt_evt_t cnt_event;

  swr_rtt_avg u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg),
      .avg_claim_valid(claim_valid),
      .avg_claim_ready(claim_ready),
      .avg_claim_slot (claim_slot),
      .avg_free_valid (free_valid),
      .avg_free_slot  (free_slot),
      .xchg           (xchg),
      .xchg_in        (xchg_in),
      .div            (div),
      .mult           (mult),
      .summary        (summary),
      .floor_valid    (floor_valid),
      .floor_flag     (floor_flag),
      .cnt_event      (cnt_event)
  );

  // Count the events the way the host does, wrapping at 2^32
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cnt_bursts  <= '0;
      cnt_orphans <= '0;
    end else begin
      cnt_bursts  <= cnt_bursts + 32'(cnt_event.bursts);
      cnt_orphans <= cnt_orphans + 32'(cnt_event.orphans);
    end
  end

  swr_mult_seq #(
      .AW(56),
      .BW(48),
      .RW(56)
  ) u_mult (
      .clk  (clk),
      .rst_n(rst_n),
      .port (mult)
  );

  swr_divider #(
      .AW(48),
      .BW(32),
      .RW(48)
  ) u_div (
      .clk  (clk),
      .rst_n(rst_n),
      .port (div)
  );

endmodule
