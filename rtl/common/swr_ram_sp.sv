// One-port RAM wrapper

module swr_ram_sp #(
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

  localparam int unsigned FLOP_LIMIT_BITS = 4096;
  localparam int unsigned NUM_SHAPES = 7;

  // Macro shapes: 512x8, 256x64, 256x128, 256x32, 128x64, 64x20, 256x256
  typedef int unsigned shape_t[NUM_SHAPES];
  localparam shape_t SHAPE_DEPTH = '{512, 256, 256, 256, 128, 64, 256};
  localparam shape_t SHAPE_WIDTH = '{8, 64, 128, 32, 64, 20, 256};

  function automatic int unsigned tiles(logic [2:0] shape);
    return ((DEPTH + SHAPE_DEPTH[shape] - 1) / SHAPE_DEPTH[shape]) *
        ((WIDTH + SHAPE_WIDTH[shape] - 1) / SHAPE_WIDTH[shape]);
  endfunction

  // Pick the shape with the fewest bits instantiated, then the fewest macros
  function automatic logic [2:0] best_shape();
    logic [2:0] best = '0;
    for (logic [2:0] shape = 3'd1; shape < 3'(NUM_SHAPES); shape++) begin
      int unsigned bits = tiles(shape) * SHAPE_DEPTH[shape] * SHAPE_WIDTH[shape];
      int unsigned best_bits = tiles(best) * SHAPE_DEPTH[best] * SHAPE_WIDTH[best];
      if (bits < best_bits || (bits == best_bits && tiles(shape) < tiles(best))) begin
        best = shape;
      end
    end
    return best;
  endfunction

  localparam bit USE_FLOPS = (DEPTH * WIDTH) <= FLOP_LIMIT_BITS;
  localparam logic [2:0] SHAPE = best_shape();
  localparam int unsigned TILE_DEPTH = SHAPE_DEPTH[SHAPE];
  localparam int unsigned TILE_WIDTH = SHAPE_WIDTH[SHAPE];
  localparam int unsigned TILE_AW = $clog2(TILE_DEPTH);
  localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
  localparam int unsigned COLS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
  localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
  localparam int unsigned PAD_WIDTH = COLS * TILE_WIDTH;

  if (USE_FLOPS) begin : g_flops

    logic [WIDTH-1:0] mem[DEPTH];

    // Write, or read with the output held between reads
    always_ff @(posedge clk) begin
      if (en && we) begin
        mem[addr] <= wdata;
      end
      if (en && !we) begin
        rdata <= mem[addr];
      end
    end

  end else begin : g_macro

    logic [ROW_W-1:0] row;
    logic [TILE_AW-1:0] tile_addr;
    logic [PAD_WIDTH-1:0] wide_wdata;
    logic [ROWS-1:0][PAD_WIDTH-1:0] row_rdata;
    /* verilator lint_off UNUSEDSIGNAL */  // macro columns past WIDTH are never read
    logic [PAD_WIDTH-1:0] wide_rdata;
    /* verilator lint_on UNUSEDSIGNAL */

    // Split the address into tile row and word
    if (ROWS > 1) begin : g_rows
      assign row = ROW_W'(addr >> TILE_AW);
    end else begin : g_one_row
      assign row = '0;
    end
    assign tile_addr  = TILE_AW'(addr);
    assign wide_wdata = PAD_WIDTH'(wdata);

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic tile_ce;
      assign tile_ce = en && (row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [TILE_WIDTH-1:0] tile_rd;
        logic [TILE_WIDTH-1:0] tile_wd;
        assign tile_wd = wide_wdata[c*TILE_WIDTH+:TILE_WIDTH];
        assign row_rdata[r][c*TILE_WIDTH+:TILE_WIDTH] = tile_rd;

        if (SHAPE == 0) begin : g_512x8
          fakeram_512x8 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else if (SHAPE == 1) begin : g_256x64
          fakeram_256x64 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else if (SHAPE == 2) begin : g_256x128
          fakeram_256x128 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else if (SHAPE == 3) begin : g_256x32
          fakeram7_256x32 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else if (SHAPE == 4) begin : g_128x64
          fakeram7_128x64 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else if (SHAPE == 5) begin : g_64x20
          fakeram_64x20 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end else begin : g_256x256
          fakeram7_256x256 u_tile (
              .rd_out (tile_rd),
              .addr_in(tile_addr),
              .we_in  (we),
              .wd_in  (tile_wd),
              .clk    (clk),
              .ce_in  (tile_ce)
          );
        end
      end
    end

    // Select the row that was read. The row is kept one-hot, so that the
    // select is a single AND-OR level behind the macros' read data.
    if (ROWS > 1) begin : g_rmux
      logic [ROWS-1:0] read_hot;

      always_ff @(posedge clk) begin
        if (en && !we) begin
          for (int r = 0; r < ROWS; r++) begin
            read_hot[r] <= (row == ROW_W'(r));
          end
        end
      end

      always_comb begin
        wide_rdata = '0;
        for (int r = 0; r < ROWS; r++) begin
          wide_rdata = wide_rdata | ({PAD_WIDTH{read_hot[r]}} & row_rdata[r]);
        end
      end
    end else begin : g_rone
      assign wide_rdata = row_rdata[0];
    end
    assign rdata = wide_rdata[WIDTH-1:0];

  end

endmodule
