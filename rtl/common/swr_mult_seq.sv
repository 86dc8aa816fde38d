// Sequential multiplier

module swr_mult_seq #(
    parameter int unsigned AW = 48,
    parameter int unsigned BW = 32,
    parameter int unsigned RW = 48
) (
    input logic clk,
    input logic rst_n,
    swr_arith_if.server port
);

  localparam int unsigned PW = AW + BW;
  localparam int unsigned COUNT_W = $clog2(BW + 1);
  localparam int unsigned LOW_W = AW / 2;
  localparam int unsigned HIGH_W = AW - LOW_W;
  localparam int unsigned LOW_TOP = BW + LOW_W - 1;

  typedef enum logic [2:0] {
    ST_IDLE,
    ST_MAGNITUDE,
    ST_MULTIPLY,
    ST_NEGATE_LOW,
    ST_NEGATE_HIGH,
    ST_DONE
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] count;
  logic [AW-1:0] multiplicand;
  logic [PW-1:0] product;
  logic negate;
  logic negate_a;
  logic negate_b;
  logic carry;

  assign port.req_ready = (state == ST_IDLE);

  // Split the accumulator's add in two halves, the high half one step behind. A step adds
  // the low half and the previous step's high half, whose carry in is the low half's carry
  // of that step, so no carry crosses the halves within a cycle. Only the high half's
  // bit 0, which the shift moves into the low half, is used in the same cycle.
  logic mid_carry;
  logic add_prev;
  logic finish;
  logic [HIGH_W:0] high_sum;
  logic [LOW_W-1:0] low_in;
  logic [LOW_W:0] low_sum;

  assign high_sum = {1'b0, product[PW-1:LOW_TOP+1]} +
      (add_prev ? {1'b0, multiplicand[AW-1:LOW_W]} : '0) + (HIGH_W + 1)'(mid_carry);
  assign low_in = {high_sum[0], product[LOW_TOP-1:BW]};
  assign low_sum = {1'b0, low_in} + (product[0] ? {1'b0, multiplicand[LOW_W-1:0]} : '0);

  // Negate the bits that leave the accumulator as they leave, by flipping each after the
  // first one, so that only the accumulator is left to negate in two halves. The carry into
  // it stays set while every bit that left is zero.
  logic out_bit;
  assign out_bit = low_sum[0] ^ (negate && !carry);

  // Take the operands as they come and their magnitudes in the next cycle, which
  // keeps the negations off the clients' request paths. Then shift-add over the
  // multiplier bits, finish the last high half, and negate the accumulator.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      finish <= 1'b0;
      port.rsp_valid <= 1'b0;
    end else begin
      port.rsp_valid <= 1'b0;
      finish <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (port.req_valid) begin
            multiplicand <= port.a;
            product <= {{AW{1'b0}}, port.b};
            negate <= port.req_signed && (port.a[AW-1] ^ port.b[BW-1]);
            negate_a <= port.req_signed && port.a[AW-1];
            negate_b <= port.req_signed && port.b[BW-1];
            mid_carry <= 1'b0;
            add_prev <= 1'b0;
            carry <= 1'b1;
            count <= COUNT_W'(BW);
            state <= ST_MAGNITUDE;
          end
        end
        ST_MAGNITUDE: begin
          if (negate_a) begin
            multiplicand <= -multiplicand;
          end
          if (negate_b) begin
            product[BW-1:0] <= -product[BW-1:0];
          end
          state <= ST_MULTIPLY;
        end
        ST_MULTIPLY: begin
          product <= {high_sum[HIGH_W:1], 1'b0, low_sum[LOW_W-1:1], out_bit, product[BW-1:1]};
          mid_carry <= low_sum[LOW_W];
          add_prev <= product[0];
          carry <= carry && !low_sum[0];
          count <= count - 1'b1;
          if (count == COUNT_W'(1)) begin
            finish <= 1'b1;
            state  <= negate ? ST_NEGATE_LOW : ST_DONE;
          end
        end
        ST_NEGATE_LOW: begin
          {carry, product[LOW_TOP-1:BW]} <= {1'b0, ~product[LOW_TOP-1:BW]} + LOW_W'(carry);
          state <= ST_NEGATE_HIGH;
        end
        ST_NEGATE_HIGH: begin
          product[PW-1:LOW_TOP] <= ~product[PW-1:LOW_TOP] + (HIGH_W + 1)'(carry);
          state <= ST_DONE;
        end
        default: begin
          port.rsp_valid <= 1'b1;
          state <= ST_IDLE;
        end
      endcase

      // Add the last high half in the cycle after the last step, above the accumulator's
      // low half, which is the only part that the low negation takes
      if (finish) begin
        product[PW-1:LOW_TOP] <= high_sum;
      end
    end
  end

  // Low and high words of the sign-extended product
  logic [2*RW-1:0] wide;
  assign wide = (2 * RW)'({{(2 * RW) {negate & (|product)}}, product} & {{(2 * RW) {1'b1}}});
  assign port.r0 = wide[RW-1:0];
  assign port.r1 = wide[2*RW-1:RW];
  assign port.rsp_err = 1'b0;

endmodule
