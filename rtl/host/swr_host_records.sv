// Record merge and result space

module swr_host_records
  import swr_pkg::*;
#(
    parameter bit HAS_AVG = 1'b1,
    parameter int unsigned CREDIT_W = 12,
    parameter int unsigned COUNT_W = 17
) (
    input logic clk,
    input logic rst_n,

    // Exchange records and burst summaries
    input  logic             xrec_valid,
    output logic             xrec_ready,
    input  logic [REC_W-1:0] xrec_data,
    input  logic             srec_valid,
    output logic             srec_ready,
    input  logic [REC_W-1:0] srec_data,

    // Merged records to the store
    output logic                 offer_valid,
    input  logic                 store_copy,
    input  logic                 store_take,
    output logic                 rec_push,
    output logic     [REC_W-1:0] rec_data,
    output logic                 acc_exchange,
    output integ_t               acc_integrity,
    output logic                 acc_summary,
    output logic                 xrec_done_valid,
    output session_t             xrec_done_session,
    output token_t               xrec_done_token,

    // Result space
    input  logic [ COUNT_W-1:0] room,
    input  logic [ COUNT_W-1:0] held,
    input  logic                reserve_valid,
    input  logic [         5:0] reserve_count,
    input  logic                unreserve_valid,
    input  logic [         5:0] unreserve_count,
    output logic [ COUNT_W-1:0] reserved,
    output logic [CREDIT_W-1:0] space
);

  localparam int unsigned SUM_W = COUNT_W + 2;

  logic summary_valid;
  logic prefer_exchange_q;
  logic lock_q;
  logic lock_exchange_q;
  logic choose_exchange;
  /* verilator lint_off UNUSEDSIGNAL */
  xchg_rec_t xrec;  // only session, token and causes are passed on
  /* verilator lint_on UNUSEDSIGNAL */

  assign summary_valid = HAS_AVG && srec_valid;
  assign xrec = xchg_rec_t'(xrec_data);

  // Alternate between the ports when both offer a record, and keep the choice
  // while the store copies a record over several cycles
  assign choose_exchange = lock_q ? lock_exchange_q :
      (xrec_valid && (!summary_valid || prefer_exchange_q));
  assign offer_valid = rst_n && (choose_exchange ? xrec_valid : summary_valid);
  assign xrec_ready = store_take && choose_exchange;
  assign srec_ready = HAS_AVG && store_take && !choose_exchange;
  assign acc_exchange = xrec_valid && xrec_ready;
  assign acc_summary = summary_valid && srec_ready;
  assign rec_push = acc_exchange || acc_summary;
  assign rec_data = choose_exchange ? xrec_data : srec_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prefer_exchange_q <= 1'b1;
      lock_q <= 1'b0;
      lock_exchange_q <= 1'b0;
    end else begin
      if (acc_exchange) begin
        prefer_exchange_q <= 1'b0;
      end else if (acc_summary) begin
        prefer_exchange_q <= 1'b1;
      end
      if (store_take) begin
        lock_q <= 1'b0;
      end else if (store_copy) begin
        lock_q <= 1'b1;
        lock_exchange_q <= choose_exchange;
      end
    end
  end

  // Pass on the accepted record's causes
  assign acc_integrity = xrec.integrity;

  // Tell the averaging unit which exchange ended
  assign xrec_done_valid = acc_exchange;
  assign xrec_done_session = xrec.session;
  assign xrec_done_token = xrec.token;

  // Reservations, never below zero. The scheduler's reservation arrives late in the cycle, so
  // both outcomes are formed and clamped before it selects one.
  logic signed [SUM_W-1:0] reserved_base;
  logic signed [SUM_W-1:0] reserved_sum;
  logic [COUNT_W-1:0] reserved_keep;
  logic [COUNT_W-1:0] reserved_add;

  always_comb begin
    reserved_base = SUM_W'(reserved);
    if (unreserve_valid) begin
      reserved_base = reserved_base - SUM_W'(unreserve_count);
    end
    if (rec_push) begin
      reserved_base = reserved_base - SUM_W'(1);
    end
    reserved_sum  = reserved_base + SUM_W'(reserve_count);
    reserved_keep = (reserved_base < 0) ? '0 : COUNT_W'(reserved_base);
    reserved_add  = (reserved_sum < 0) ? '0 : COUNT_W'(reserved_sum);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reserved <= '0;
    end else begin
      reserved <= reserve_valid ? reserved_add : reserved_keep;
    end
  end

  // Space left for new reservations
  logic signed [SUM_W-1:0] free;

  assign free = SUM_W'(room) - SUM_W'(held) - SUM_W'(reserved);

  always_comb begin
    if (!rst_n || free <= 0) begin
      space = '0;
    end else if (free >= SUM_W'(2 ** CREDIT_W - 1)) begin
      space = '1;
    end else begin
      space = CREDIT_W'(free);
    end
  end

endmodule
