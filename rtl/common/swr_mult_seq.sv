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
  localparam int unsigned HALF = PW / 2;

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
  logic [AW:0] partial;

  assign port.req_ready = (state == ST_IDLE);
  assign partial = {1'b0, product[PW-1:BW]} + (product[0] ? {1'b0, multiplicand} : '0);

  // Take the operands as they come and their magnitudes in the next cycle, which
  // keeps the negations off the clients' request paths. Then shift-add over the
  // multiplier bits and negate the product in two halves.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      port.rsp_valid <= 1'b0;
    end else begin
      port.rsp_valid <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (port.req_valid) begin
            multiplicand <= port.a;
            product <= {{AW{1'b0}}, port.b};
            negate <= port.req_signed && (port.a[AW-1] ^ port.b[BW-1]);
            negate_a <= port.req_signed && port.a[AW-1];
            negate_b <= port.req_signed && port.b[BW-1];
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
          product <= {partial, product[BW-1:1]};
          count   <= count - 1'b1;
          if (count == COUNT_W'(1)) begin
            state <= negate ? ST_NEGATE_LOW : ST_DONE;
          end
        end
        ST_NEGATE_LOW: begin
          {carry, product[HALF-1:0]} <= {1'b0, ~product[HALF-1:0]} + 1'b1;
          state <= ST_NEGATE_HIGH;
        end
        ST_NEGATE_HIGH: begin
          product[PW-1:HALF] <= ~product[PW-1:HALF] + (PW - HALF)'(carry);
          state <= ST_DONE;
        end
        default: begin
          port.rsp_valid <= 1'b1;
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Low and high words of the sign-extended product
  logic [2*RW-1:0] wide;
  assign wide = (2 * RW)'({{(2 * RW) {negate & (|product)}}, product} & {{(2 * RW) {1'b1}}});
  assign port.r0 = wide[RW-1:0];
  assign port.r1 = wide[2*RW-1:RW];
  assign port.rsp_err = 1'b0;

endmodule
