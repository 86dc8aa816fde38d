// Matcher session table

module swr_matcher_table
  import swr_pkg::*;
  import swr_matcher_pkg::*;
#(
    parameter int unsigned NUM_SESSIONS = 256
) (
    input logic clk,
    input logic rst_n,
    input logic read,
    /* verilator lint_off UNUSEDSIGNAL */  // a smaller table reads the low bits alone
    input session_t read_session,
    input logic write,
    input session_t write_session,
    /* verilator lint_on UNUSEDSIGNAL */
    input entry_t write_entry,
    output entry_t rdata,
    output logic sweep_busy
);

  localparam int unsigned SESSION_AW = (NUM_SESSIONS > 1) ? $clog2(NUM_SESSIONS) : 1;
  localparam int unsigned TABLE_FLOP_BITS = 512;
  localparam int unsigned TABLE_REGFILE_BITS = 4096;
  // A 64-bit word makes the wrapper take one 64x64 register file rather than two 32x46
  localparam int unsigned TABLE_REGFILE_W = 64;

  logic [SESSION_AW-1:0] init_addr;
  logic ram_en;
  logic ram_we;
  logic [SESSION_AW-1:0] ram_addr;
  logic [ENTRY_W-1:0] ram_wdata;

  // Clear the session table after reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_busy <= 1'b1;
      init_addr  <= '0;
    end else if (sweep_busy) begin
      init_addr <= init_addr + 1'b1;
      if (init_addr == SESSION_AW'(NUM_SESSIONS - 1)) begin
        sweep_busy <= 1'b0;
      end
    end
  end

  // Write stage 2's word, or read the word of the command issued
  assign ram_en = sweep_busy || read || write;
  assign ram_we = sweep_busy || write;
  always_comb begin
    if (sweep_busy) begin
      ram_addr  = init_addr;
      ram_wdata = '0;
    end else if (write) begin
      ram_addr  = SESSION_AW'(write_session);
      ram_wdata = write_entry;
    end else begin
      ram_addr  = SESSION_AW'(read_session);
      ram_wdata = '0;
    end
  end

  // Keep a table of 513 to 4,096 bits in a register file, which the one-port wrapper would
  // leave in flops. Stage 0 reads only while nothing writes, so one address serves both ports.
  if (NUM_SESSIONS * ENTRY_W > TABLE_FLOP_BITS && NUM_SESSIONS * ENTRY_W <= TABLE_REGFILE_BITS)
  begin : g_table_regfile
    /* verilator lint_off UNUSEDSIGNAL */  // the padding reads back as zero
    logic [TABLE_REGFILE_W-1:0] table_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    swr_ram_1r1w #(
        .DEPTH(NUM_SESSIONS),
        .WIDTH(TABLE_REGFILE_W),
        .MACRO(1'b1)
    ) u_table (
        .clk  (clk),
        .re   (ram_en && !ram_we),
        .raddr(ram_addr),
        .rdata(table_rdata),
        .we   (ram_we),
        .waddr(ram_addr),
        .wdata(TABLE_REGFILE_W'(ram_wdata))
    );

    assign rdata = entry_t'(table_rdata[ENTRY_W-1:0]);
  end else begin : g_table_sp
    logic [ENTRY_W-1:0] table_rdata;

    swr_ram_sp #(
        .DEPTH(NUM_SESSIONS),
        .WIDTH(ENTRY_W)
    ) u_table (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(table_rdata)
    );

    assign rdata = entry_t'(table_rdata);
  end

endmodule
