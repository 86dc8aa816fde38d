// 64x64 register file macro, simulation model

module fakeregfile_64x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 5:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 5:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  logic [63:0] mem[64];

  // Read unknown data when a write hits the same word, which the macro does not define
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= (wen_in && (waddr_in == raddr_in)) ? 'x : mem[raddr_in];
    end
  end

  // Write the masked bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

endmodule
