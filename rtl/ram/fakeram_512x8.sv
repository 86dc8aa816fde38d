// 512x8 one-port SRAM macro, simulation model

module fakeram_512x8 (
    output logic [7:0] rd_out,
    input  logic [8:0] addr_in,
    input  logic       we_in,
    input  logic [7:0] wd_in,
    input  logic       clk,
    input  logic       ce_in
);

  logic [7:0] mem[512];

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
