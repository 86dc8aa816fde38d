// Result space reservation

interface swr_credit_if #(
    parameter int unsigned CW = 12
) (
    input logic clk,
    input logic rst_n
);

  // Records that can still be reserved
  logic [CW-1:0] space;

  // Reserve before an exchange or burst starts, give back what was not used
  logic          reserve_valid;
  logic [5:0]    reserve_count;
  logic          unreserve_valid;
  logic [5:0]    unreserve_count;

  modport host(output space, input reserve_valid, input reserve_count,
               input unreserve_valid, input unreserve_count);
  modport user(input space, output reserve_valid, output reserve_count,
               output unreserve_valid, output unreserve_count);

endinterface
