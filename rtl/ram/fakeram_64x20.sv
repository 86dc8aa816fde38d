// 64x20 one-port SRAM macro, simulation model

module fakeram_64x20 (
    output logic [19:0] rd_out,
    input  logic [ 5:0] addr_in,
    input  logic        we_in,
    input  logic [19:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  logic [19:0] mem[64];

  // Write, or read with the output held between reads
  always_ff @(posedge clk) begin
    if (ce_in && we_in) begin
      mem[addr_in] <= wd_in;
    end
    if (ce_in && !we_in) begin
      rd_out <= mem[addr_in];
    end
  end

endmodule
