// Carry-select adder

module swr_timebase_csadd #(
    parameter int unsigned WIDTH = 48,
    parameter int unsigned SPLIT = 24
) (
    input  logic [WIDTH-1:0] a,
    input  logic [WIDTH-1:0] b,
    input  logic             carry,
    output logic [WIDTH-1:0] sum
);

  localparam int unsigned HIGH_W = WIDTH - SPLIT;

  logic [SPLIT:0] low;
  logic [HIGH_W-1:0] high_carry0;
  /* verilator lint_off UNUSEDSIGNAL */  // bit 0 only brings in the carry
  logic [HIGH_W:0] high_carry1;
  /* verilator lint_on UNUSEDSIGNAL */

  // Add both halves at once, the high half for either carry
  assign low = {1'b0, a[SPLIT-1:0]} + {1'b0, b[SPLIT-1:0]} + (SPLIT + 1)'(carry);
  assign high_carry0 = a[WIDTH-1:SPLIT] + b[WIDTH-1:SPLIT];
  assign high_carry1 = {a[WIDTH-1:SPLIT], 1'b1} + {b[WIDTH-1:SPLIT], 1'b1};

  // Pick the high half by the low half's carry
  assign sum = {low[SPLIT] ? high_carry1[HIGH_W:1] : high_carry0, low[SPLIT-1:0]};

endmodule
