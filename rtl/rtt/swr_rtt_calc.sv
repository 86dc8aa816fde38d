// RTT with clock-ratio correction

module swr_rtt_calc
  import swr_pkg::*;
#(
    parameter int unsigned MULT_AW = 56,
    parameter int unsigned MULT_BW = 48,
    parameter int unsigned RTT_W   = 24
) (
    input logic clk,
    input logic rst_n,

    input logic                    start,
    input ts_t                     t1,
    input ts_t                     t2,
    input ts_t                     t3,
    input ts_t                     t4,
    input logic signed [CFO_W-1:0] cfo_hz,
    input logic        [     31:0] recip,

    output logic                    busy,
    output logic                    done,
    output logic signed [RTT_W-1:0] rtt,
    output logic                    in_range,

    swr_arith_if.client mult
);

  // Name the interval, correction and result widths
  localparam int unsigned SPAN_W = TS_W + 1;
  localparam int unsigned CORR_W = 2 * MULT_AW - 63;
  localparam int unsigned RESULT_W = CORR_W + 1;
  localparam int unsigned ROUND_BIT = 62 - MULT_AW;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_DIFF,
    ST_RATIO_REQ,
    ST_RATIO_WAIT,
    ST_CORR_REQ,
    ST_CORR_WAIT,
    ST_SUM,
    ST_DONE
  } state_e;

  state_e state;
  ts_t stamp1;
  ts_t stamp2;
  ts_t stamp3;
  ts_t stamp4;
  logic signed [TS_W-1:0] peer;
  logic signed [TS_W-1:0] local_turn;
  logic signed [SPAN_W-1:0] span;
  logic [MULT_AW-1:0] mult_a;
  logic [MULT_BW-1:0] mult_b;
  logic signed [CORR_W-1:0] correction;
  logic round_up;
  logic signed [RESULT_W-1:0] result;

  assign busy = (state != ST_IDLE);
  assign done = (state == ST_DONE);

  // Drive the multiplier from registers
  assign mult.req_valid = (state == ST_RATIO_REQ) || (state == ST_CORR_REQ);
  assign mult.req_signed = 1'b1;
  assign mult.a = mult_a;
  assign mult.b = mult_b;

  // Sequence one exchange
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_DIFF;
          end
        end
        ST_DIFF: begin
          state <= ST_RATIO_REQ;
        end
        ST_RATIO_REQ: begin
          if (mult.req_ready) begin
            state <= ST_RATIO_WAIT;
          end
        end
        ST_RATIO_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_CORR_REQ;
          end
        end
        ST_CORR_REQ: begin
          if (mult.req_ready) begin
            state <= ST_CORR_WAIT;
          end
        end
        ST_CORR_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_SUM;
          end
        end
        ST_SUM: begin
          state <= ST_DONE;
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Compute the intervals, the ratio and the sum
  always_ff @(posedge clk) begin
    if (state == ST_IDLE && start) begin
      stamp1 <= t1;
      stamp2 <= t2;
      stamp3 <= t3;
      stamp4 <= t4;
      mult_a <= MULT_AW'(cfo_hz);
      mult_b <= MULT_BW'({1'b0, recip});
    end

    // Take both intervals modulo 2^48
    if (state == ST_DIFF) begin
      peer <= stamp4 - stamp1;
      local_turn <= stamp3 - stamp2;
    end

    if (state == ST_RATIO_REQ) begin
      span <= SPAN_W'(peer) - SPAN_W'(local_turn);
    end

    // Multiply the local interval by the clock ratio next
    if (state == ST_RATIO_WAIT && mult.rsp_valid) begin
      mult_a <= mult.r0;
      mult_b <= MULT_BW'(local_turn);
    end

    // Keep product bits 111:63 and round on bit 62
    if (state == ST_CORR_WAIT && mult.rsp_valid) begin
      correction <= mult.r1[MULT_AW-1:ROUND_BIT+1];
      round_up   <= mult.r1[ROUND_BIT];
    end

    if (state == ST_SUM) begin
      result <= RESULT_W'(span) - RESULT_W'(correction) - RESULT_W'({1'b0, round_up});
    end
  end

  assign rtt = result[RTT_W-1:0];
  assign in_range = (result[RESULT_W-1:RTT_W-1] == '0) || (result[RESULT_W-1:RTT_W-1] == '1);

endmodule
