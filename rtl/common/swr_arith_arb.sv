// Two-client arbiter for a shared sequential unit

module swr_arith_arb (
    input logic clk,
    input logic rst_n,
    swr_arith_if.server client0,
    swr_arith_if.server client1,
    swr_arith_if.client server
);

  logic busy;
  logic owner;
  logic last_owner;
  logic pick;

  // Round robin between waiting clients
  always_comb begin
    if (client0.req_valid && client1.req_valid) begin
      pick = !last_owner;
    end else begin
      pick = client1.req_valid;
    end
  end

  assign server.req_valid  = !busy && (client0.req_valid || client1.req_valid);
  assign server.req_signed = pick ? client1.req_signed : client0.req_signed;
  assign server.a          = pick ? client1.a : client0.a;
  assign server.b          = pick ? client1.b : client0.b;

  assign client0.req_ready = !busy && !pick && server.req_ready;
  assign client1.req_ready = !busy && pick && server.req_ready;

  // Hold the grant until the result returns
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      owner      <= 1'b0;
      last_owner <= 1'b1;
    end else if (!busy && server.req_valid && server.req_ready) begin
      busy       <= 1'b1;
      owner      <= pick;
      last_owner <= pick;
    end else if (busy && server.rsp_valid) begin
      busy <= 1'b0;
    end
  end

  assign client0.rsp_valid = server.rsp_valid && busy && !owner;
  assign client1.rsp_valid = server.rsp_valid && busy && owner;
  assign client0.r0        = server.r0;
  assign client0.r1        = server.r1;
  assign client0.rsp_err   = server.rsp_err;
  assign client1.r0        = server.r0;
  assign client1.r1        = server.r1;
  assign client1.rsp_err   = server.rsp_err;

endmodule
