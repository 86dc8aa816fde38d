// One-read one-write RAM wrapper

module swr_ram_1r1w #(
    parameter int unsigned DEPTH = 64,
    parameter int unsigned WIDTH = 32,
    // Place a register file macro even at 4,096 bits or less
    parameter bit MACRO = 1'b0,
    localparam int unsigned AW = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic             clk,
    input  logic             re,
    input  logic [   AW-1:0] raddr,
    output logic [WIDTH-1:0] rdata,
    input  logic             we,
    input  logic [   AW-1:0] waddr,
    input  logic [WIDTH-1:0] wdata,
    // Bits to write, all of them unless connected
    input  logic [WIDTH-1:0] wmask = '1
);

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam bit USE_FLOPS = !MACRO && ((DEPTH * WIDTH) <= FLOP_LIMIT_BITS);
  // Pick the register file that instantiates the fewest bits, the larger one on a tie
  localparam int unsigned BITS_32 = ((DEPTH + 31) / 32) * 32 * ((WIDTH + 45) / 46) * 46;
  localparam int unsigned BITS_64 = ((DEPTH + 63) / 64) * 64 * ((WIDTH + 63) / 64) * 64;
  localparam int unsigned BITS_128 = ((DEPTH + 127) / 128) * 128 * ((WIDTH + 63) / 64) * 64;
  localparam int unsigned TILE_DEPTH = ((BITS_128 <= BITS_64) && (BITS_128 <= BITS_32)) ? 128 :
      (BITS_64 <= BITS_32) ? 64 : 32;
  localparam int unsigned TILE_WIDTH = (TILE_DEPTH == 32) ? 46 : 64;
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Read the old word when a write hits the same address
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
      if (we) begin
        mem[waddr] <= (mem[waddr] & ~wmask) | (wdata & wmask);
      end
    end

  end else begin : g_macro

    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] last_read_row;
    logic [PAD_WIDTH-1:0] wide_wdata;
    logic [PAD_WIDTH-1:0] wide_wmask;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;

    if (ROWS > 1) begin : g_rows
      assign read_row  = ROW_W'(raddr >> TILE_AW);
      assign write_row = ROW_W'(waddr >> TILE_AW);
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end
    assign wide_wdata = PAD_WIDTH'(wdata);
    assign wide_wmask = PAD_WIDTH'(wmask);

    // Remember which row the last read came from
    always_ff @(posedge clk) begin
      if (re) begin
        last_read_row <= read_row;
      end
    end

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      for (genvar c = 0; c < COLS; c++) begin : g_col
        if (TILE_DEPTH == 32) begin : g_32x46
          fakeregfile_32x46 u_tile (
              .rclk     (clk),
              .ren_in   (re && (read_row == ROW_W'(r))),
              .raddr_in (TILE_AW'(raddr)),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (we && (write_row == ROW_W'(r))),
              .waddr_in (TILE_AW'(waddr)),
              .wdata_in (wide_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wide_wmask[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else if (TILE_DEPTH == 64) begin : g_64x64
          fakeregfile_64x64 u_tile (
              .rclk     (clk),
              .ren_in   (re && (read_row == ROW_W'(r))),
              .raddr_in (TILE_AW'(raddr)),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (we && (write_row == ROW_W'(r))),
              .waddr_in (TILE_AW'(waddr)),
              .wdata_in (wide_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wide_wmask[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end else begin : g_128x64
          fakeregfile_128x64 u_tile (
              .rclk     (clk),
              .ren_in   (re && (read_row == ROW_W'(r))),
              .raddr_in (TILE_AW'(raddr)),
              .rdata_out(row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (we && (write_row == ROW_W'(r))),
              .waddr_in (TILE_AW'(waddr)),
              .wdata_in (wide_wdata[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in (wide_wmask[c*TILE_WIDTH+:TILE_WIDTH])
          );
        end
      end
    end

    assign rdata = WIDTH'(row_rdata[(ROWS > 1) ? last_read_row : ROW_W'(0)]);

  end

endmodule
