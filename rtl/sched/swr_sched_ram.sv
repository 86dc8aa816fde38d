// Scheduler table RAM

module swr_sched_ram #(
    parameter int unsigned DEPTH = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             en,
    input  logic             we,
    input  logic [   AW-1:0] addr,
    input  logic [WIDTH-1:0] wdata,
    output logic [WIDTH-1:0] rdata
);

  // A table of 32 to 64 words fits register files of its own depth, which instantiate fewer
  // bits than the one-port macros of 128 words and more
  localparam bit REGFILE = (DEPTH >= 32) && (DEPTH <= 64);

  if (REGFILE) begin : g_regfile
    swr_ram_1r1w #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH),
        .MACRO(1'b1)
    ) u_ram (
        .clk  (clk),
        .re   (en && !we),
        .raddr(addr),
        .rdata(rdata),
        .we   (en && we),
        .waddr(addr),
        .wdata(wdata)
    );
  end else begin : g_one_port
    swr_ram_sp #(
        .DEPTH(DEPTH),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

endmodule
