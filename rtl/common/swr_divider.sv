// Sequential divider

module swr_divider #(
    parameter int unsigned AW = 48,
    parameter int unsigned BW = 32,
    parameter int unsigned RW = 48
) (
    input logic clk,
    input logic rst_n,
    swr_arith_if.server port
);

  localparam int unsigned COUNT_W = $clog2(AW + 1);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_DIVIDE,
    ST_SIGN,
    ST_DONE
  } state_e;

  state_e state;
  logic [COUNT_W-1:0] count;
  logic [AW-1:0] quotient;
  logic [BW:0] remainder;
  logic [BW-1:0] rest;
  logic [BW-1:0] divisor;
  logic negate_quotient;
  logic negate_remainder;
  logic by_zero;
  logic [BW+1:0] shifted;
  (* keep *) logic [BW+1:0] trial_add;
  (* keep *) logic [BW+1:0] trial_sub;
  logic [BW+1:0] trial;

  // Negate an operand by flipping every bit above its lowest one, found by a prefix OR in
  // log2 levels. Written as a subtraction, synthesis builds the carry as one long chain on
  // the request path.
  function automatic logic [AW-1:0] magnitude_a(logic [AW-1:0] value, logic is_signed);
    logic [AW-1:0] ones_up_to;
    ones_up_to = value;
    for (int unsigned span = 1; span < AW; span *= 2) begin
      ones_up_to = ones_up_to | (ones_up_to << span);
    end
    return value ^ ((ones_up_to << 1) & {AW{is_signed && value[AW-1]}});
  endfunction

  function automatic logic [BW-1:0] magnitude_b(logic [BW-1:0] value, logic is_signed);
    logic [BW-1:0] ones_up_to;
    ones_up_to = value;
    for (int unsigned span = 1; span < BW; span *= 2) begin
      ones_up_to = ones_up_to | (ones_up_to << span);
    end
    return value ^ ((ones_up_to << 1) & {BW{is_signed && value[BW-1]}});
  endfunction

  assign port.req_ready = (state == ST_IDLE);

  // Add and subtract at once, then pick by the sign of the partial remainder.
  // Both sums are kept apart so that synthesis does not fold the sign back into
  // one adder's operand, which puts its fan-out in front of the carry path.
  assign shifted = {remainder, quotient[AW-1]};
  assign trial_add = shifted + {2'b0, divisor};
  assign trial_sub = shifted - {2'b0, divisor};
  assign trial = remainder[BW] ? trial_add : trial_sub;

  // Non-restoring division, one quotient bit per cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      port.rsp_valid <= 1'b0;
    end else begin
      port.rsp_valid <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (port.req_valid) begin
            quotient <= magnitude_a(port.a, port.req_signed);
            divisor <= magnitude_b(port.b, port.req_signed);
            remainder <= '0;
            count <= COUNT_W'(AW);
            negate_quotient <= port.req_signed && (port.a[AW-1] ^ port.b[BW-1]);
            negate_remainder <= port.req_signed && port.a[AW-1];
            by_zero <= (port.b == '0);
            state <= ST_DIVIDE;
          end
        end
        ST_DIVIDE: begin
          remainder <= trial[BW:0];
          quotient <= {quotient[AW-2:0], !trial[BW]};
          count <= count - 1'b1;
          if (count == COUNT_W'(1)) begin
            state <= ST_SIGN;
          end
        end
        ST_SIGN: begin
          if (by_zero) begin
            quotient <= '1;
          end else if (negate_quotient) begin
            quotient <= -quotient;
          end
          rest  <= remainder[BW] ? remainder[BW-1:0] + divisor : remainder[BW-1:0];
          state <= ST_DONE;
        end
        ST_DONE: begin
          if (negate_remainder) begin
            rest <= -rest;
          end
          port.rsp_valid <= 1'b1;
          state <= ST_IDLE;
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase
    end
  end

  // Result stays on the port until the next request completes
  assign port.r0 = RW'(quotient);
  assign port.r1 = RW'(rest);
  assign port.rsp_err = by_zero;

endmodule
