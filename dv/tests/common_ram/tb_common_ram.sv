// RAM wrapper test wrapper

module tb_common_ram (
    input  logic         clk,
    input  logic         en,
    input  logic         we,
    input  logic [ 10:0] addr,
    input  logic [223:0] wdata,
    input  logic         re,
    input  logic [ 10:0] raddr,
    output logic [ 15:0] flop_rdata,
    output logic [ 23:0] tile_rdata,
    output logic [ 63:0] wide_rdata,
    output logic [223:0] context_rdata,
    output logic [ 17:0] narrow_rdata,
    output logic [ 39:0] regfile_rdata,
    output logic [ 35:0] small_regfile_rdata
);

  swr_ram_sp #(
      .DEPTH(64),
      .WIDTH(16)
  ) u_flop (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[5:0]),
      .wdata(wdata[15:0]),
      .rdata(flop_rdata)
  );

  swr_ram_sp #(
      .DEPTH(2048),
      .WIDTH(24)
  ) u_tile (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata[23:0]),
      .rdata(tile_rdata)
  );

  swr_ram_sp #(
      .DEPTH(512),
      .WIDTH(64)
  ) u_wide (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[8:0]),
      .wdata(wdata[63:0]),
      .rdata(wide_rdata)
  );

  swr_ram_sp #(
      .DEPTH(256),
      .WIDTH(224)
  ) u_context (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[7:0]),
      .wdata(wdata),
      .rdata(context_rdata)
  );

  swr_ram_sp #(
      .DEPTH(256),
      .WIDTH(18)
  ) u_narrow (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr[7:0]),
      .wdata(wdata[17:0]),
      .rdata(narrow_rdata)
  );

  swr_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(40),
      .RDW_OLD_OK(1'b1)
  ) u_regfile (
      .clk  (clk),
      .re   (re),
      .raddr(raddr[7:0]),
      .rdata(regfile_rdata),
      .we   (en && we),
      .waddr(addr[7:0]),
      .wdata(wdata[39:0])
  );

  swr_ram_1r1w #(
      .DEPTH(32),
      .WIDTH(36),
      .MACRO(1'b1),
      .RDW_OLD_OK(1'b1)
  ) u_small_regfile (
      .clk  (clk),
      .re   (re),
      .raddr(raddr[4:0]),
      .rdata(small_regfile_rdata),
      .we   (en && we),
      .waddr(addr[4:0]),
      .wdata(wdata[35:0])
  );

endmodule
