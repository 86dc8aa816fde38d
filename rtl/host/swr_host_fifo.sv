// Result FIFO read over the register port

module swr_host_fifo
  import swr_pkg::*;
#(
    parameter int unsigned RECORDS = 32,
    localparam int unsigned WORDS_PER_RECORD = REC_W / 32,
    localparam int unsigned WORD_IDX_W = $clog2(WORDS_PER_RECORD),
    localparam int unsigned HELD_W = $clog2(RECORDS + 1)
) (
    input logic clk,
    input logic rst_n,

    // Records in, copied word by word while the offer is held
    input  logic              offer,
    input  logic [ REC_W-1:0] offer_data,
    output logic              copy,
    output logic              take,
    output logic [HELD_W-1:0] held,
    output logic              delivered,

    // Word reads
    input  logic                  pop,
    output logic [    HELD_W-1:0] records,
    output logic [WORD_IDX_W-1:0] word_index,
    output logic                  out_valid,
    output logic [          31:0] out_data
);

  localparam int unsigned WORDS = RECORDS * WORDS_PER_RECORD;
  localparam int unsigned LEVEL_W = $clog2(WORDS + 8);

  logic [HELD_W-1:0] held_q;
  logic [HELD_W-1:0] records_q;
  logic [WORD_IDX_W-1:0] copy_word_q;
  logic [WORD_IDX_W-1:0] read_word_q;
  logic word_valid;
  logic fifo_in_ready;
  logic last_pop;
  logic [31:0] word_data;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [LEVEL_W-1:0] fifo_level;  // whole records are counted here instead
  /* verilator lint_on UNUSEDSIGNAL */

  // Copy the offered record one word a cycle while a whole record fits, and take it with its
  // last word
  assign word_valid = rst_n && offer && held_q != HELD_W'(RECORDS);
  assign copy = word_valid && fifo_in_ready;
  assign take = copy && copy_word_q == '1;
  assign last_pop = pop && read_word_q == '1;
  assign delivered = take;
  assign held = held_q;
  assign records = records_q;
  assign word_index = read_word_q;
  assign word_data = offer_data[copy_word_q*32+:32];

  swr_fifo_ram #(
      .WIDTH(32),
      .DEPTH(WORDS)
  ) u_words (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (1'b0),
      .in_valid (word_valid),
      .in_ready (fifo_in_ready),
      .in_data  (word_data),
      .out_valid(out_valid),
      .out_ready(pop),
      .out_data (out_data),
      .level    (fifo_level)
  );

  // Count whole and partly read records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q      <= '0;
      records_q   <= '0;
      copy_word_q <= '0;
      read_word_q <= '0;
    end else begin
      held_q <= held_q + HELD_W'(take) - HELD_W'(last_pop);
      records_q <= records_q + HELD_W'(take) - HELD_W'(last_pop);
      if (copy) begin
        copy_word_q <= copy_word_q + 1'b1;
      end
      if (pop) begin
        read_word_q <= read_word_q + 1'b1;
      end
    end
  end

endmodule
