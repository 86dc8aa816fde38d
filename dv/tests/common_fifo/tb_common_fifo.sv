// FIFO test wrapper

module tb_common_fifo (
    input  logic        clk,
    input  logic        rst_n,
    input  logic        flush,
    input  logic        in_valid,
    input  logic [15:0] in_data,
    input  logic        out_ready,
    output logic        flop_in_ready,
    output logic        flop_out_valid,
    output logic [15:0] flop_out_data,
    output logic [ 3:0] flop_level,
    output logic        ram_in_ready,
    output logic        ram_out_valid,
    output logic [15:0] ram_out_data,
    output logic [ 6:0] ram_level,
    output logic        held_in_ready,
    output logic        held_out_valid,
    output logic [15:0] held_out_data,
    output logic [ 6:0] held_level
);

  swr_fifo #(
      .WIDTH(16),
      .DEPTH(8)
  ) u_flop (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (flop_in_ready),
      .in_data  (in_data),
      .out_valid(flop_out_valid),
      .out_ready(out_ready),
      .out_data (flop_out_data),
      .level    (flop_level)
  );

  swr_fifo_ram #(
      .WIDTH(16),
      .DEPTH(64)
  ) u_ram (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (ram_in_ready),
      .in_data  (in_data),
      .out_valid(ram_out_valid),
      .out_ready(out_ready),
      .out_data (ram_out_data),
      .level    (ram_level)
  );

  swr_fifo_ram #(
      .WIDTH    (16),
      .DEPTH    (64),
      .HELD_HEAD(1'b1)
  ) u_held (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (flush),
      .in_valid (in_valid),
      .in_ready (held_in_ready),
      .in_data  (in_data),
      .out_valid(held_out_valid),
      .out_ready(out_ready),
      .out_data (held_out_data),
      .level    (held_level)
  );

endmodule
