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

    // Exchange offered by the matcher, taken while ready is high
    input  logic                    offer_valid,
    input  ts_t                     t1,
    input  ts_t                     t2,
    input  ts_t                     t3,
    input  ts_t                     t4,
    input  logic signed [CFO_W-1:0] cfo_hz,
    input  logic        [     31:0] recip,
    output logic                    ready,
    input  logic                    start,

    // RTT floor, read in the cycle before the answer
    input  logic               floor_en,
    input  logic signed [31:0] floor_ps,
    output logic               answer,
    output logic               below,

    // Result, held until accepted
    output logic                    busy,
    output logic                    done,
    input  logic                    accept,
    output logic signed [RTT_W-1:0] rtt,
    output logic                    in_range,

    swr_arith_if.client mult
);

  // Name the interval and product bit positions
  localparam int unsigned SPAN_W = TS_W + 2;
  localparam int unsigned PRODUCT_TOP = MULT_AW + MULT_BW - 1;
  localparam int unsigned SIGN_BIT = PRODUCT_TOP - MULT_AW;
  localparam int unsigned CORR_LSB = 63 - MULT_AW;
  localparam int unsigned ROUND_BIT = 62 - MULT_AW;
  localparam int unsigned CORR_W = SIGN_BIT - CORR_LSB + 1;
  localparam int unsigned LOW_W = SPAN_W / 2;
  localparam int unsigned HIGH_W = SPAN_W - LOW_W;
  localparam int unsigned STAMP_HIGH_W = TS_W - LOW_W;

  typedef enum logic [3:0] {
    ST_IDLE,
    ST_HOLD,
    ST_TAKE,
    ST_SPAN_LOW,
    ST_SPAN_HIGH,
    ST_RATIO_REQ,
    ST_RATIO_WAIT,
    ST_CORR_WAIT,
    ST_CORR_HIGH,
    ST_FLOOR,
    ST_ANSWER,
    ST_DONE
  } state_e;

  state_e state;
  logic signed [SPAN_W-1:0] span;
  logic signed [TS_W-1:0] local_turn;
  logic signed [CFO_W-1:0] cfo;
  logic [LOW_W:0] peer_low;
  logic signed [STAMP_HIGH_W-1:0] peer_high;
  logic [LOW_W:0] local_low;
  logic [STAMP_HIGH_W-1:0] local_high;
  logic signed [CORR_W-1:0] correction;
  logic round_up;
  logic [SPAN_W-1:0] subtrahend;
  logic round_in;
  logic borrow;
  logic [LOW_W:0] low_diff;

  assign ready = rst_n && (state == ST_TAKE);
  assign busy = (state != ST_IDLE) && (state != ST_TAKE);
  assign done = (state == ST_ANSWER) || (state == ST_DONE);
  assign answer = (state == ST_ANSWER);

  // Take both intervals modulo 2^48 in halves over the cycles before the transfer
  assign peer_low = {1'b0, t4[LOW_W-1:0]} - {1'b0, t1[LOW_W-1:0]};
  assign peer_high = t4[TS_W-1:LOW_W] - t1[TS_W-1:LOW_W] - STAMP_HIGH_W'(borrow);
  assign local_low = {1'b0, t3[LOW_W-1:0]} - {1'b0, t2[LOW_W-1:0]};
  assign local_high = t3[TS_W-1:LOW_W] - t2[TS_W-1:LOW_W] - STAMP_HIGH_W'(borrow);

  // Bits 103:63 of the second product, whose sign is bit 103 because abs(L x K) < 2^102
  assign correction = mult.r1[SIGN_BIT:CORR_LSB];
  assign round_up = mult.r1[ROUND_BIT];

  // Subtract L, then C and its rounding bit, from the span in two halves with the borrow between
  // them, which keeps each subtraction short. The product holds through the second half.
  always_comb begin
    if (state == ST_SPAN_LOW || state == ST_SPAN_HIGH) begin
      subtrahend = SPAN_W'(local_turn);
      round_in   = 1'b0;
    end else begin
      subtrahend = SPAN_W'(correction);
      round_in   = round_up;
    end
  end

  assign low_diff = {1'b0, span[LOW_W-1:0]} - {1'b0, subtrahend[LOW_W-1:0]} - (LOW_W + 1)'(round_in);

  // Ask for K, then for L x K in the cycle that K returns
  always_comb begin
    mult.req_valid = 1'b0;
    mult.a = MULT_AW'(cfo);
    mult.b = MULT_BW'({1'b0, recip});
    if (state == ST_RATIO_REQ) begin
      mult.req_valid = 1'b1;
    end
    if (state == ST_RATIO_WAIT) begin
      mult.req_valid = mult.rsp_valid;
      mult.a = mult.r0;
      mult.b = MULT_BW'(local_turn);
    end
  end
  assign mult.req_signed = 1'b1;

  // Sequence one exchange
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (offer_valid) begin
            state <= ST_HOLD;
          end
        end
        ST_HOLD: begin
          state <= ST_TAKE;
        end
        ST_TAKE: begin
          state <= start ? ST_SPAN_LOW : ST_IDLE;
        end
        ST_SPAN_LOW: begin
          state <= ST_SPAN_HIGH;
        end
        ST_SPAN_HIGH: begin
          state <= ST_RATIO_REQ;
        end
        ST_RATIO_REQ: begin
          if (mult.req_ready) begin
            state <= ST_RATIO_WAIT;
          end
        end
        ST_RATIO_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_CORR_WAIT;
          end
        end
        ST_CORR_WAIT: begin
          if (mult.rsp_valid) begin
            state <= ST_CORR_HIGH;
          end
        end
        ST_CORR_HIGH: begin
          state <= ST_FLOOR;
        end
        ST_FLOOR: begin
          state <= ST_ANSWER;
        end

        // Hold the result while the insertion is busy, which the answer does not wait for
        default: begin
          state <= accept ? ST_IDLE : ST_DONE;
        end
      endcase
    end
  end

  // Form R = P - L - C in one register
  always_ff @(posedge clk) begin
    case (state)
      ST_IDLE: begin
        {borrow, span[LOW_W-1:0]} <= peer_low;
      end
      ST_HOLD: begin
        span[SPAN_W-1:LOW_W] <= HIGH_W'(peer_high);
        {borrow, local_turn[LOW_W-1:0]} <= local_low;
      end
      ST_TAKE: begin
        local_turn[TS_W-1:LOW_W] <= local_high;
        cfo <= cfo_hz;
      end
      ST_SPAN_LOW: begin
        {borrow, span[LOW_W-1:0]} <= low_diff;
      end
      ST_CORR_WAIT: begin
        if (mult.rsp_valid) begin
          {borrow, span[LOW_W-1:0]} <= low_diff;
        end
      end
      ST_SPAN_HIGH, ST_CORR_HIGH: begin
        span[SPAN_W-1:LOW_W] <= span[SPAN_W-1:LOW_W] - subtrahend[SPAN_W-1:LOW_W] - HIGH_W'(borrow);
      end
      default: begin
      end
    endcase
  end

  // Compare the whole signed RTT with the floor, ahead of the 24-bit range check. An RTT
  // outside the 32-bit range lies beyond every floor, so its sign decides.
  logic fits_floor;
  logic signed [31:0] span_low;

  assign fits_floor = (span[SPAN_W-1:31] == '0) || (span[SPAN_W-1:31] == '1);
  assign span_low   = span[31:0];

  always_ff @(posedge clk) begin
    if (state == ST_FLOOR) begin
      below <= floor_en && (fits_floor ? (span_low < floor_ps) : span[SPAN_W-1]);
    end
  end

  assign rtt = span[RTT_W-1:0];
  assign in_range = (span[SPAN_W-1:RTT_W-1] == '0) || (span[SPAN_W-1:RTT_W-1] == '1);

endmodule
