// Insertion sorter for one burst

module swr_rtt_sorter #(
    parameter int unsigned DEPTH = 32,
    parameter int unsigned WIDTH = 32
) (
    input logic clk,
    input logic rst_n,

    input logic                    clear,
    input logic                    insert,
    input logic signed [WIDTH-1:0] value,
    input logic                    pop,

    output logic signed [WIDTH-1:0] head
);

  logic [DEPTH-1:0] filled;
  logic signed [WIDTH-1:0] entry[DEPTH];
  logic [DEPTH-1:0] ahead;

  // Place the new value ahead of every entry that is empty or larger
  always_comb begin
    for (int i = 0; i < DEPTH; i++) begin
      ahead[i] = !filled[i] || (value < entry[i]);
    end
  end

  // Track occupancy as a thermometer code from entry 0
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      filled <= '0;
    end else if (clear) begin
      filled <= '0;
    end else if (insert) begin
      filled <= {filled[DEPTH-2:0], 1'b1};
    end else if (pop) begin
      filled <= {1'b0, filled[DEPTH-1:1]};
    end
  end

  // Shift the larger entries up on insert, every entry down on pop
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic signed [WIDTH-1:0] below;
    logic signed [WIDTH-1:0] above;
    logic take_below;

    if (i == 0) begin : g_first
      assign below = value;
      assign take_below = 1'b0;
    end else begin : g_next
      assign below = entry[i-1];
      assign take_below = ahead[i-1];
    end

    if (i == DEPTH - 1) begin : g_last
      assign above = entry[i];
    end else begin : g_inner
      assign above = entry[i+1];
    end

    always_ff @(posedge clk) begin
      if (insert && !clear) begin
        if (ahead[i]) begin
          entry[i] <= take_below ? below : value;
        end
      end else if (pop && !clear) begin
        entry[i] <= above;
      end
    end
  end

  assign head = entry[0];

endmodule
